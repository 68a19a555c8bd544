// Indirect target tables

module ol_ittage
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type itt_req_t = ol_itt_upd_req_t,
    parameter type itt_rsp_t = ol_itt_upd_rsp_t
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      filter_i,
    input ol_sweep_t sweep_i,

    // S2 read, S3 result
    input  logic        rd_valid_i,
    input  logic        rd_filtered_i,
    input  pc_t         rd_pc_i,
    input  ol_ckpt_t    rd_ckpt_i,
    input  ctx_id_t     rd_ctx_i,
    output ol_itt_rsp_t rsp_o,

    // Training ports
    input  itt_req_t [IttageTables-1:0] upd_req_i,
    output itt_rsp_t [IttageTables-1:0] upd_rsp_o,

    // Trace and counted events
    output logic       [IttageTables-1:0] wr_valid_o,
    output itt_row_t   [IttageTables-1:0] wr_row_o,
    output itt_entry_t [IttageTables-1:0] wr_data_o,
    output logic       [             1:0] read_count_o,
    output logic       [             1:0] write_count_o
);

  // Gate the clock
  logic clk_gated;

  ol_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  localparam int unsigned Tables = Cfg.ittage_tables;
  localparam int unsigned Rows = Cfg.ittage_entries;
  localparam int unsigned EntryBits = $bits(itt_entry_t);
  localparam int unsigned UpperLsb = IttTargetBits + 1;

  typedef logic [VaddrBits-1:UpperLsb] itt_upper_t;

  // Sweep kinds
  logic sweep_on;
  logic sweep_clear;
  logic ctx_read;
  logic ctx_write;

  assign sweep_on = sweep_i.valid && sweep_i.mask.ittage;
  assign sweep_clear = sweep_on && !sweep_i.ctx_only;
  assign ctx_read = sweep_on && sweep_i.ctx_only && !sweep_i.phase;
  assign ctx_write = sweep_on && sweep_i.ctx_only && sweep_i.phase;

  // Prediction read rows and tags
  // A filtered read takes no part in arbitration and never returns its rows or a hit. While
  // CTRL.FILTER is clear it is made in each table that grants no training access in its cycle.
  logic pred_read;
  logic pred_used;
  logic pred_open;
  itt_row_t [Tables-1:0] rd_row;
  itt_tag_t [Tables-1:0] rd_tag;

  assign pred_read = rd_valid_i && enable_i && !sweep_on;
  assign pred_used = pred_read && !rd_filtered_i;
  assign pred_open = pred_read && rd_filtered_i && !filter_i;

  always_comb begin
    for (int unsigned j = 0; j < Tables; j++) begin
      rd_row[j] = itt_row_of(rd_pc_i, rd_ckpt_i, j);
      rd_tag[j] = itt_tag_of(rd_pc_i, rd_ckpt_i, j);
    end
  end

  // Per-table port and macro
  itt_entry_t [Tables-1:0] rdata;
  logic [Tables-1:0] train_read;
  logic [Tables-1:0] train_write;
  logic [Tables-1:0] merge_write;
  logic [Tables-1:0] pred_made;
  logic [Tables-1:0] ctx_clear;

  for (genvar j = 0; j < Tables; j++) begin : gen_table
    logic free;
    logic same_row;
    logic macro_req;
    logic macro_we;
    itt_row_t macro_row;
    itt_entry_t macro_wdata;
    itt_entry_t macro_rdata;
    itt_entry_t cleared;
    logic bypass_valid_q;
    itt_entry_t bypass_q;
    logic rdata_valid_q;
    itt_row_t rdata_row_q;

    // Grant training when the macro is free, or a write to the row prediction reads
    assign free = enable_i && !sweep_on && !pred_used;
    assign same_row = pred_used && upd_req_i[j].row == rd_row[j];
    assign upd_rsp_o[j].gnt = free || (same_row && upd_req_i[j].write);
    assign train_read[j] = upd_req_i[j].valid && !upd_req_i[j].write && upd_rsp_o[j].gnt;
    assign train_write[j] = upd_req_i[j].valid && upd_req_i[j].write && upd_rsp_o[j].gnt;
    assign merge_write[j] = train_write[j] && pred_used;
    assign pred_made[j] = pred_used || (pred_open && !train_read[j] && !train_write[j]);

    // Clear the valid bit of an entry that carries the reclaimed ID
    // The phase 1 cycle sees the row read in phase 0, so no write is issued when nothing matches.
    assign ctx_clear[j] = ctx_write && rdata[j].valid && rdata[j].ctx == sweep_i.ctx;

    always_comb begin
      cleared = rdata[j];
      cleared.valid = 1'b0;
    end

    // Drive the macro
    assign macro_req = sweep_clear || ctx_read || ctx_clear[j] || pred_made[j] || train_read[j] ||
        train_write[j];
    assign macro_we = sweep_clear || ctx_clear[j] || train_write[j];

    always_comb begin
      if (sweep_on) begin
        macro_row   = sweep_i.row;
        macro_wdata = sweep_clear ? '0 : cleared;
      end else if (pred_used || !(train_read[j] || train_write[j])) begin
        macro_row   = rd_row[j];
        macro_wdata = upd_req_i[j].wdata;
      end else begin
        macro_row   = upd_req_i[j].row;
        macro_wdata = upd_req_i[j].wdata;
      end
    end

    ol_sram_sp #(
        .Depth(Rows),
        .Width(EntryBits)
    ) u_macro (
        .clk_i  (clk_gated),
        .req_i  (macro_req),
        .we_i   (macro_we),
        .addr_i (macro_row),
        .wdata_i(macro_wdata),
        .rdata_o(macro_rdata)
    );

    // Return the written row to a prediction read merged with a write
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_valid_q <= 1'b0;
      end else if (macro_req && (!macro_we || merge_write[j])) begin
        bypass_valid_q <= merge_write[j];
      end
    end

    always_ff @(posedge clk_gated) begin
      if (merge_write[j]) begin
        bypass_q <= upd_req_i[j].wdata;
      end
    end

    assign rdata[j] = bypass_valid_q ? bypass_q : macro_rdata;

    // Return every prediction and training read to the port
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        rdata_valid_q <= 1'b0;
        rdata_row_q   <= '0;
      end else begin
        rdata_valid_q <= pred_used || train_read[j];
        if (pred_used || train_read[j]) begin
          rdata_row_q <= macro_row;
        end
      end
    end

    assign upd_rsp_o[j].rdata_valid = rdata_valid_q;
    assign upd_rsp_o[j].rdata_row = rdata_row_q;
    assign upd_rsp_o[j].rdata = rdata[j];

    // Trace training writes
    assign wr_valid_o[j] = train_write[j];
    assign wr_row_o[j] = upd_req_i[j].row;
    assign wr_data_o[j] = upd_req_i[j].wdata;
  end

  // Carry the read key to S3
  logic s3_valid_q;
  itt_upper_t s3_upper_q;
  ctx_id_t s3_ctx_q;
  itt_row_t [Tables-1:0] s3_row_q;
  itt_tag_t [Tables-1:0] s3_tag_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= pred_used;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (pred_used) begin
      s3_upper_q <= rd_pc_i[VaddrBits-1:UpperLsb];
      s3_ctx_q   <= rd_ctx_i;
      s3_row_q   <= rd_row;
      s3_tag_q   <= rd_tag;
    end
  end

  // Compare tags and pick the longest hitting table
  always_comb begin
    rsp_o = '0;
    if (s3_valid_q) begin
      rsp_o.meta.read = 1'b1;
      rsp_o.meta.row  = s3_row_q;
      rsp_o.meta.tag  = s3_tag_q;
      for (int unsigned j = 0; j < Tables; j++) begin
        rsp_o.meta.hit[j] = rdata[j].valid && rdata[j].tag == s3_tag_q[j] &&
            rdata[j].ctx == s3_ctx_q;
        rsp_o.meta.u[j] = rdata[j].valid && rdata[j].u;
        if (rsp_o.meta.hit[j]) begin
          rsp_o.hit    = 1'b1;
          rsp_o.target = {s3_upper_q, rdata[j].target};
        end
      end
    end
  end

  // Count macro accesses
  always_comb begin
    read_count_o  = '0;
    write_count_o = '0;
    for (int unsigned j = 0; j < Tables; j++) begin
      read_count_o  = read_count_o + 2'(pred_made[j]) + 2'(train_read[j]);
      write_count_o = write_count_o + 2'(train_write[j]);
    end
  end

  // Check parameters
  if (Tables != IttageTables || Rows != SramRows) begin : gen_size_check
    $error("ol_ittage needs the package indirect-table sizes");
  end

`ifndef SYNTHESIS
  logic [Tables-1:0] gnt;
  logic [Tables-1:0] rdata_valid;
  logic [Tables-1:0] row_match;

  always_comb begin
    for (int unsigned j = 0; j < Tables; j++) begin
      gnt[j] = upd_rsp_o[j].gnt;
      rdata_valid[j] = upd_rsp_o[j].rdata_valid;
      row_match[j] = upd_req_i[j].row == rd_row[j];
    end
  end

  // Port priority
  NoReadInSweep_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) sweep_on |-> !(rd_valid_i && enable_i));

  NoGrantInSweep_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) sweep_on |-> gnt == '0);

  NoTrainingReadUnderPrediction_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) pred_used |-> train_read == '0);

  MergeSameRow_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) (merge_write & ~row_match) == '0);

  // Context sweep
  ContextWriteAfterRead_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) ctx_write |-> $past(
      ctx_read
  ) && $past(
      sweep_i.row
  ) == sweep_i.row);

  // Read data returns
  ReadReturns_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) pred_used |=> rdata_valid == '1);

  FilteredNotReturned_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      pred_read && rd_filtered_i |=> (rdata_valid & ~$past(
      train_read
  )) == '0 && !rsp_o.meta.read && !rsp_o.hit);

  FilteredYields_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) pred_read && rd_filtered_i |-> gnt == '1);

  FilteredSkipped_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      pred_read && rd_filtered_i |-> (pred_made & (train_read | train_write)) == '0 &&
      (filter_i -> pred_made == '0));

  FilteredMadeWhenFree_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      pred_open |-> (pred_made | train_read | train_write) == '1);

  TrainingReadReturns_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) train_read != '0 |=> (rdata_valid & $past(
      train_read
  )) == $past(
      train_read
  ));

  ControlKnown_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !$isunknown(
      {rsp_o.hit, rsp_o.meta.read, rsp_o.meta.hit, gnt, wr_valid_o, read_count_o, write_count_o}
  ));
`endif

endmodule
