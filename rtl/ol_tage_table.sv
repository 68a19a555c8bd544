// Tagged table

module ol_tage_table
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type tage_req_t = ol_tage_upd_req_t,
    parameter type tage_rsp_t = ol_tage_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      filter_i,
    input logic      sweep_i,
    input sram_row_t sweep_row_i,

    // S1 read
    input logic      rd_valid_i,
    input logic      rd_filtered_i,
    input tage_row_t rd_row_i,
    input tage_tag_t rd_tag_i,

    // S2 result
    output tage_row_t s2_row_o,
    output tage_tag_t s2_tag_o,
    output logic [1:0] s2_hit_o,
    output tage_line_t s2_line_o,

    // Training port
    input  tage_req_t upd_req_i,
    output tage_rsp_t upd_rsp_o,

    // Counted events
    output logic [1:0] read_count_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned HalfRows = Cfg.tage_rows / Halves;
  localparam int unsigned LineBits = $bits(tage_line_t);
  localparam logic [TageCtrBits-1:0] SweepCtr = 3'd3;

  // Arbitrate each half: sweep, then prediction read, then training
  logic rd_half;
  logic upd_half;
  logic rd_fire;
  logic rd_made;
  logic rd_used;
  logic same_row;
  logic bypass;
  logic train_read;
  logic train_write;
  logic [Halves-1:0] pred_half;
  logic [Halves-1:0] pred_en;
  logic [Halves-1:0] train_en;

  // A filtered read claims no half. While CTRL.FILTER is clear it is made only in a cycle in which
  // the table grants no training or aging access.
  assign rd_fire = rd_valid_i && !sweep_i;
  assign rd_used = rd_fire && !rd_filtered_i;
  assign rd_made = rd_used || (rd_fire && rd_filtered_i && !filter_i && !train_read && !train_write);
  assign rd_half = rd_row_i[TageIdxBits-1];
  assign upd_half = upd_req_i.row[TageIdxBits-1];
  assign same_row = rd_row_i == upd_req_i.row;

  // Grant free halves and same-row writes
  assign upd_rsp_o.gnt = enable_i && !sweep_i &&
      (!rd_used || rd_half != upd_half || (upd_req_i.write && same_row));
  assign train_read = upd_req_i.valid && !upd_req_i.write && upd_rsp_o.gnt;
  assign train_write = upd_req_i.valid && upd_req_i.write && upd_rsp_o.gnt;
  assign bypass = rd_used && train_write && same_row;

  // Drive the two macros
  logic [Halves-1:0] sram_req;
  logic [Halves-1:0] sram_we;
  sram_row_t [Halves-1:0] sram_addr;
  tage_line_t sram_wdata;
  tage_line_t [Halves-1:0] sram_rdata;
  tage_entry_t sweep_entry;

  assign sweep_entry = '{tag: '0, ctr: SweepCtr, u: '0};
  assign sram_wdata  = sweep_i ? {sweep_entry, sweep_entry} : upd_req_i.wdata;

  // Place the prediction row on the address for a bypass too, as both rows are equal. This keeps
  // the row compare off the macro address path.
  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      pred_half[h] = rd_used && rd_half == 1'(h);
      pred_en[h]   = rd_made && rd_half == 1'(h);
      train_en[h]  = upd_req_i.valid && upd_rsp_o.gnt && upd_half == 1'(h);
      sram_req[h]  = sweep_i || pred_en[h] || train_en[h];
      sram_we[h]   = sweep_i || (train_en[h] && upd_req_i.write);
      if (sweep_i) begin
        sram_addr[h] = sweep_row_i;
      end else if (pred_half[h] || !train_en[h]) begin
        sram_addr[h] = rd_row_i[SramRowBits-1:0];
      end else begin
        sram_addr[h] = upd_req_i.row[SramRowBits-1:0];
      end
    end
  end

  for (genvar h = 0; h < Halves; h++) begin : gen_half
    ol_sram_sp #(
        .Depth(HalfRows),
        .Width(LineBits)
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (sram_req[h]),
        .we_i   (sram_we[h]),
        .addr_i (sram_addr[h]),
        .wdata_i(sram_wdata),
        .rdata_o(sram_rdata[h])
    );
  end

  // Register the S1 read and the row returned to training
  logic s2_valid_q;
  tage_row_t s2_row_q;
  tage_tag_t s2_tag_q;
  logic s2_bypass_q;
  tage_line_t s2_bypass_line_q;
  logic rsp_valid_q;
  logic rsp_train_q;
  tage_row_t rsp_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_row_q <= '0;
      s2_tag_q <= '0;
      s2_bypass_q <= 1'b0;
      s2_bypass_line_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_train_q <= 1'b0;
      rsp_row_q <= '0;
    end else begin
      s2_valid_q  <= rd_used;
      s2_bypass_q <= bypass;
      if (rd_used) begin
        s2_row_q <= rd_row_i;
        s2_tag_q <= rd_tag_i;
      end
      if (bypass) begin
        s2_bypass_line_q <= upd_req_i.wdata;
      end
      rsp_valid_q <= rd_used || train_read;
      rsp_train_q <= train_read;
      if (train_read) begin
        rsp_row_q <= upd_req_i.row;
      end else if (rd_used) begin
        rsp_row_q <= rd_row_i;
      end
    end
  end

  // Select the line that the prediction read sees
  tage_line_t s2_line;

  always_comb begin
    if (s2_bypass_q) begin
      s2_line = s2_bypass_line_q;
    end else begin
      s2_line = sram_rdata[s2_row_q[TageIdxBits-1]];
    end
  end

  // Compare the tags of both entries
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      s2_hit_o[s] = s2_valid_q && s2_line[s].tag == s2_tag_q;
    end
  end

  assign s2_row_o = s2_row_q;
  assign s2_tag_o = s2_tag_q;
  assign s2_line_o = s2_line;

  // Return the read row, training first
  assign upd_rsp_o.rdata_valid = rsp_valid_q;
  assign upd_rsp_o.rdata_row = rsp_row_q;
  assign upd_rsp_o.rdata = rsp_train_q ? sram_rdata[rsp_row_q[TageIdxBits-1]] : s2_line;

  // Count a bypass as a write alone
  assign read_count_o = 2'(rd_made && !bypass) + 2'(train_read);

  // The aging mark goes to the trace only, which ol_bpu takes from the request
  logic unused_aging;
  assign unused_aging = upd_req_i.aging;

  // Check parameters
  if (HalfRows != SramRows || LineBits != 2 * (TageTagMax + TageCtrBits + TageUsefulBits))
  begin : gen_size_check
    $error("ol_tage_table needs two 256-row halves of the package line");
  end

`ifndef SYNTHESIS
  // Assertions
  NoGrantInSweep_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !upd_rsp_o.gnt);
  for (genvar h = 0; h < Halves; h++) begin : gen_half_checks
    OneAccess_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {sweep_i, pred_en[h] && !(train_en[h] && upd_req_i.write), train_en[h]}
    ));
    NoReadBesideTraining_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pred_half[h] && train_en[h] |-> upd_req_i.write && same_row);
  end
  S2OnlyAfterRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> $past(rd_used && rst_ni));
  ReadData_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_used || train_read |=>
                   upd_rsp_o.rdata_valid);
  ReadDataOnlyAfterRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_used || train_read) |=>
                   !upd_rsp_o.rdata_valid);
  FilteredYields_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_fire && rd_filtered_i && enable_i |-> upd_rsp_o.gnt);
  FilteredSkipped_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_fire && rd_filtered_i && (filter_i || train_read || train_write) |->
                   pred_en == '0);
  FilteredMadeWhenFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_fire && rd_filtered_i && !filter_i && !upd_req_i.valid |-> pred_en != '0);
  FilteredNoHit_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire && rd_filtered_i |=> s2_hit_o == '0);
  TrainingRowFirst_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_read |=>
                   upd_rsp_o.rdata_row == $past(
      upd_req_i.row
  ));
`endif

endmodule
