// Direction predictor

module ol_tage
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type upd_req_t = ol_bim_upd_req_t,
    parameter type upd_rsp_t = ol_bim_upd_rsp_t,
    parameter type tage_req_t = ol_tage_upd_req_t,
    parameter type tage_rsp_t = ol_tage_upd_rsp_t
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      filter_i,
    input ol_sweep_t sweep_i,

    // S1 read, S2 result
    input  logic        rd_valid_i,
    input  logic        rd_filtered_i,
    input  pc_t         rd_pc_i,
    input  ol_ckpt_t    rd_ckpt_i,
    output ol_dir_rsp_t rsp_o,

    // Training ports
    input  upd_req_t                   upd_req_i,
    output upd_rsp_t                   upd_rsp_o,
    input  tage_req_t [TageTables-1:0] tage_upd_req_i,
    output tage_rsp_t [TageTables-1:0] tage_upd_rsp_o,

    // Trace and counted events
    output logic                            wr_valid_o,
    output sram_row_t                       wr_row_o,
    output logic       [    BimRowBits-1:0] wr_pred_o,
    output logic       [BimHystRowBits-1:0] wr_hyst_o,
    output logic       [    TageTables-1:0] tage_wr_valid_o,
    output logic       [    TageTables-1:0] tage_wr_aging_o,
    output tage_row_t  [    TageTables-1:0] tage_wr_row_o,
    output tage_line_t [    TageTables-1:0] tage_wr_data_o,
    output logic       [               2:0] read_count_o,
    output logic       [               1:0] write_count_o,
    output logic       [               3:0] tage_read_count_o,
    output logic       [               2:0] tage_write_count_o
);

  // Gate the clock
  logic clk_gated;

  ol_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  localparam int unsigned BimRows = Cfg.sram_rows;
  localparam int unsigned PredBits = Cfg.bim_entries / Cfg.sram_rows;
  localparam int unsigned HystBits = Cfg.bim_hyst_entries / Cfg.sram_rows;
  localparam int unsigned PredSelBits = $clog2(PredBits);
  localparam int unsigned HystSelBits = $clog2(HystBits);
  localparam int unsigned BimMacros = 2;
  localparam int unsigned Tables = Cfg.tage_tables;

  typedef logic [BimIdxBits-1:0] bim_idx_t;
  typedef logic [PredSelBits-1:0] pred_sel_t;
  typedef logic [PredBits-1:0] pred_row_t;
  typedef logic [HystBits-1:0] hyst_row_t;

  // Decode sweep and read
  // A filtered read takes no part in arbitration and never returns its row or a result. While
  // CTRL.FILTER is clear it is made in each array that grants no training access in its cycle.
  logic sweep_write;
  logic pred_read;
  logic pred_used;
  logic pred_open;

  // The context sweep of a reclaim leaves the direction predictors alone, as they are not tagged.
  assign sweep_write = sweep_i.valid && sweep_i.mask.tage && !sweep_i.ctx_only;
  assign pred_read   = rd_valid_i && enable_i && !sweep_write;
  assign pred_used   = pred_read && !rd_filtered_i;
  assign pred_open   = pred_read && rd_filtered_i && !filter_i;

  // ---------------------------------------------------------------------------------------------
  // Bimodal

  // Index slot 0 at S1
  bim_idx_t  rd_idx;
  sram_row_t bim_rd_row;

  assign rd_idx = {bim_block_of(rd_pc_i), 1'b0};
  assign bim_rd_row = rd_idx[BimIdxBits-1:PredSelBits];

  // Grant free macros or a same-row write
  logic bim_same_row;
  logic bim_train_read;
  logic bim_train_write;
  logic bim_bypass;
  logic bim_pred_made;

  assign bim_same_row = bim_rd_row == upd_req_i.row;
  assign upd_rsp_o.gnt = enable_i && !sweep_write &&
      (!pred_used || (upd_req_i.write && bim_same_row));
  assign bim_train_read = upd_req_i.valid && !upd_req_i.write && upd_rsp_o.gnt;
  assign bim_train_write = upd_req_i.valid && upd_req_i.write && upd_rsp_o.gnt;
  assign bim_pred_made = pred_used || (pred_open && !bim_train_read && !bim_train_write);
  assign bim_bypass = pred_used && bim_train_write;

  // Drive the bimodal macros
  logic bim_req;
  logic bim_we;
  sram_row_t bim_row;
  pred_row_t pred_wdata;
  hyst_row_t hyst_wdata;
  pred_row_t pred_rdata;
  hyst_row_t hyst_rdata;

  assign bim_req = sweep_write || bim_pred_made || bim_train_read || bim_train_write;
  assign bim_we  = sweep_write || bim_train_write;

  // Place the prediction row on the address for a bypass too, as both rows are equal.
  always_comb begin
    if (sweep_write) begin
      bim_row = sweep_i.row;
      pred_wdata = '0;
      hyst_wdata = '1;
    end else begin
      bim_row = pred_used || !(bim_train_read || bim_train_write) ? bim_rd_row : upd_req_i.row;
      pred_wdata = upd_req_i.pred;
      hyst_wdata = upd_req_i.hyst;
    end
  end

  ol_sram_sp #(
      .Depth(BimRows),
      .Width(PredBits)
  ) u_bim_pred (
      .clk_i  (clk_gated),
      .req_i  (bim_req),
      .we_i   (bim_we),
      .addr_i (bim_row),
      .wdata_i(pred_wdata),
      .rdata_o(pred_rdata)
  );

  ol_sram_sp #(
      .Depth(BimRows),
      .Width(HystBits)
  ) u_bim_hyst (
      .clk_i  (clk_gated),
      .req_i  (bim_req),
      .we_i   (bim_we),
      .addr_i (bim_row),
      .wdata_i(hyst_wdata),
      .rdata_o(hyst_rdata)
  );

  // Carry the bimodal read to S2
  logic s2_valid_q;
  pred_sel_t s2_sel_q;
  logic bim_bypass_q;
  pred_row_t bim_bypass_pred_q;
  hyst_row_t bim_bypass_hyst_q;
  logic bim_rsp_valid_q;
  sram_row_t bim_rsp_row_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_sel_q <= '0;
      bim_bypass_q <= 1'b0;
      bim_bypass_pred_q <= '0;
      bim_bypass_hyst_q <= '0;
      bim_rsp_valid_q <= 1'b0;
      bim_rsp_row_q <= '0;
    end else begin
      s2_valid_q <= pred_used;
      bim_bypass_q <= bim_bypass;
      bim_rsp_valid_q <= pred_used || bim_train_read;
      if (pred_used) begin
        s2_sel_q <= rd_idx[PredSelBits-1:0];
      end
      if (bim_bypass) begin
        bim_bypass_pred_q <= upd_req_i.pred;
        bim_bypass_hyst_q <= upd_req_i.hyst;
      end
      if (pred_used || bim_train_read) begin
        bim_rsp_row_q <= bim_row;
      end
    end
  end

  // Take the written row after a bypass
  pred_row_t bim_pred_row;
  hyst_row_t bim_hyst_row;

  assign bim_pred_row = bim_bypass_q ? bim_bypass_pred_q : pred_rdata;
  assign bim_hyst_row = bim_bypass_q ? bim_bypass_hyst_q : hyst_rdata;

  // Select the bimodal counters of both slots
  logic [1:0] bim_pred;
  logic [1:0] bim_hyst;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      bim_pred[s] = bim_pred_row[s2_sel_q|pred_sel_t'(s)];
      bim_hyst[s] = bim_hyst_row[s2_sel_q[PredSelBits-1-:HystSelBits]];
    end
  end

  // Return every bimodal read to training
  assign upd_rsp_o.rdata_valid = bim_rsp_valid_q;
  assign upd_rsp_o.rdata_row = bim_rsp_row_q;
  assign upd_rsp_o.pred = bim_pred_row;
  assign upd_rsp_o.hyst = bim_hyst_row;

  // ---------------------------------------------------------------------------------------------
  // Tagged tables

  // Hash the S1 rows and tags
  tage_row_t [Tables-1:0] rd_row;
  tage_tag_t [Tables-1:0] rd_tag;

  always_comb begin
    for (int t = 0; t < Tables; t++) begin
      rd_row[t] = tage_row_of(rd_pc_i, rd_ckpt_i, t);
      rd_tag[t] = tage_tag_of(rd_pc_i, rd_ckpt_i, t);
    end
  end

  tage_row_t [Tables-1:0] table_s2_row;
  tage_tag_t [Tables-1:0] table_s2_tag;
  logic [Tables-1:0][1:0] table_s2_hit;
  tage_line_t [Tables-1:0] table_s2_line;
  logic [Tables-1:0][1:0] table_read_count;

  for (genvar t = 0; t < Tables; t++) begin : gen_table
    ol_tage_table #(
        .Cfg       (Cfg),
        .tage_req_t(tage_req_t),
        .tage_rsp_t(tage_rsp_t)
    ) u_table (
        .clk_i        (clk_gated),
        .rst_ni       (rst_ni),
        .enable_i     (enable_i),
        .filter_i     (filter_i),
        .sweep_i      (sweep_write),
        .sweep_row_i  (sweep_i.row),
        .rd_valid_i   (pred_read),
        .rd_filtered_i(rd_filtered_i),
        .rd_row_i     (rd_row[t]),
        .rd_tag_i     (rd_tag[t]),
        .s2_row_o     (table_s2_row[t]),
        .s2_tag_o     (table_s2_tag[t]),
        .s2_hit_o     (table_s2_hit[t]),
        .s2_line_o    (table_s2_line[t]),
        .upd_req_i    (tage_upd_req_i[t]),
        .upd_rsp_o    (tage_upd_rsp_o[t]),
        .wr_valid_o   (tage_wr_valid_o[t]),
        .wr_aging_o   (tage_wr_aging_o[t]),
        .wr_row_o     (tage_wr_row_o[t]),
        .wr_data_o    (tage_wr_data_o[t]),
        .read_count_o (table_read_count[t])
    );
  end

  // Gather the metadata of the S2 read
  ol_tage_meta_t meta;

  always_comb begin
    meta = '0;
    if (s2_valid_q) begin
      for (int t = 0; t < Tables; t++) begin
        meta.row[t] = table_s2_row[t];
        meta.tag[t] = table_s2_tag[t];
        for (int s = 0; s < 2; s++) begin
          meta.hit[s][t] = table_s2_hit[t][s];
          meta.ctr[s][t] = table_s2_line[t][s].ctr;
          meta.u[s][t]   = table_s2_line[t][s].u;
        end
      end
    end
  end

  // Pick provider and direction per slot
  always_comb begin
    rsp_o = '0;
    if (s2_valid_q) begin
      rsp_o.bim_pred = bim_pred;
      rsp_o.bim_hyst = bim_hyst;
      rsp_o.meta = meta;
      for (int s = 0; s < 2; s++) begin
        rsp_o.pick[s] = tage_pick(meta, s, bim_pred[s], bim_hyst[s]);
        rsp_o.dir[s]  = rsp_o.pick[s].dir;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Trace and counted events

  // Report bimodal training writes
  assign wr_valid_o = bim_train_write;
  assign wr_row_o = upd_req_i.row;
  assign wr_pred_o = upd_req_i.pred;
  assign wr_hyst_o = upd_req_i.hyst;

  // Count a bypass as a write alone, because the macro performs no read in that cycle.
  assign read_count_o = (bim_pred_made && !bim_bypass) || bim_train_read ? 3'(BimMacros) : '0;
  assign write_count_o = bim_train_write ? 2'(BimMacros) : '0;

  // Add up the tagged-table accesses
  always_comb begin
    tage_read_count_o  = '0;
    tage_write_count_o = '0;
    for (int t = 0; t < Tables; t++) begin
      tage_read_count_o  = tage_read_count_o + 4'(table_read_count[t]);
      tage_write_count_o = tage_write_count_o + 3'(tage_wr_valid_o[t]);
    end
  end

  // Tie off unused sweep fields
  logic unused_sweep;
  assign unused_sweep = ^{sweep_i.mask, sweep_i.phase, sweep_i.ctx};

  // Check parameters
  if (PredBits != BimRowBits || HystBits != BimHystRowBits || BimRows != SramRows ||
      Tables != TageTables) begin : gen_size_check
    $error("ol_tage needs the package bimodal and tagged-table sizes");
  end

`ifndef SYNTHESIS
  // Assertions
  NoReadInSweep_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   sweep_write |-> !(rd_valid_i && enable_i));
  NoGrantInSweep_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) sweep_write |-> !upd_rsp_o.gnt);
  BimOneAccess_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) $onehot0(
      {sweep_write, bim_pred_made && !bim_train_write, bim_train_read, bim_train_write}
  ));
  BimNoReadBesideTraining_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   pred_used && upd_req_i.valid && upd_rsp_o.gnt |->
                   upd_req_i.write && bim_same_row);
  BimReadData_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) pred_used || bim_train_read |=>
                   upd_rsp_o.rdata_valid);
  BimReadDataOnlyAfterRead_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !(pred_used || bim_train_read) |=>
                   !upd_rsp_o.rdata_valid);
  FilteredBimYields_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   pred_read && rd_filtered_i |-> upd_rsp_o.gnt);
  FilteredBimMacrosOff_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   pred_read && rd_filtered_i && (filter_i || upd_req_i.valid) |->
                   !bim_req || bim_we || bim_train_read);
  FilteredBimMadeWhenFree_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   pred_open && !upd_req_i.valid |-> bim_req);
  FilteredBimNoResult_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   pred_read && rd_filtered_i |=> rsp_o == '0);
`endif

endmodule
