// Training progress proof harness

module ol_progress_formal
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,
    input ol_sweep_t       sweep_i,

    input logic       commit_valid_i,
    input ol_update_t commit_i,
    input logic       decode_valid_i,
    input ol_update_t decode_i,

    input ol_btb_upd_rsp_t                     btb_rsp_i,
    input logic                                region_hit_i,
    input region_idx_t                         region_idx_i,
    input ol_bim_upd_rsp_t                     bim_rsp_i,
    input ol_tage_upd_rsp_t [  TageTables-1:0] tage_rsp_i,
    input ol_sc_upd_rsp_t                      sc_rsp_i,
    input ol_itt_upd_rsp_t  [IttageTables-1:0] itt_rsp_i
);

  localparam int unsigned Depth = 4;

  // Shrink the queue, the one size of the configuration that this unit reads
  function automatic ol_cfg_t formal_cfg();
    ol_cfg_t cfg;
    cfg = OL_CFG;
    cfg.update_queue = Depth;
    return cfg;
  endfunction

  localparam ol_cfg_t Cfg = formal_cfg();

  logic commit_drop;
  logic decode_drop;
  ol_btb_upd_req_t btb_req;
  upper_t region_upper;
  ctx_id_t region_ctx;
  ol_bim_upd_req_t bim_req;
  ol_tage_upd_req_t [TageTables-1:0] tage_req;
  ol_sc_upd_req_t sc_req;
  ol_itt_upd_req_t [IttageTables-1:0] itt_req;
  logic hold;
  logic bim_silent;
  logic [TageTables-1:0] tage_silent;
  logic sc_silent;
  logic [IttageTables-1:0] itt_silent;
  logic empty;
  logic [CtxIds-1:0] ctx_in_use;

  ol_update #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .discard_i     (discard_i),
      .sweep_i       (sweep_i),
      .commit_valid_i(commit_valid_i),
      .commit_i      (commit_i),
      .decode_valid_i(decode_valid_i),
      .decode_i      (decode_i),
      .commit_drop_o (commit_drop),
      .decode_drop_o (decode_drop),
      .btb_req_o     (btb_req),
      .btb_rsp_i     (btb_rsp_i),
      .region_upper_o(region_upper),
      .region_ctx_o  (region_ctx),
      .region_hit_i  (region_hit_i),
      .region_idx_i  (region_idx_i),
      .bim_req_o     (bim_req),
      .bim_rsp_i     (bim_rsp_i),
      .tage_req_o    (tage_req),
      .tage_rsp_i    (tage_rsp_i),
      .sc_req_o      (sc_req),
      .sc_rsp_i      (sc_rsp_i),
      .itt_req_o     (itt_req),
      .itt_rsp_i     (itt_rsp_i),
      .hold_o        (hold),
      .bim_silent_o  (bim_silent),
      .tage_silent_o (tage_silent),
      .sc_silent_o   (sc_silent),
      .itt_silent_o  (itt_silent),
      .empty_o       (empty),
      .ctx_in_use_o  (ctx_in_use)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // Return every granted training read in the next cycle
  logic btb_read_q;
  btb_set_t btb_read_set_q;
  logic bim_read_q;
  sram_row_t bim_read_row_q;
  logic [TageTables-1:0] tage_read_q;
  tage_row_t [TageTables-1:0] tage_read_row_q;
  logic sc_read_q;
  sram_row_t sc_read_row_q;
  logic [IttageTables-1:0] itt_read_q;
  itt_row_t [IttageTables-1:0] itt_read_row_q;

  always_ff @(posedge clk_i) begin
    btb_read_q <= btb_req.valid && !btb_req.write && btb_rsp_i.gnt;
    btb_read_set_q <= btb_req.set;
    bim_read_q <= bim_req.valid && !bim_req.write && bim_rsp_i.gnt;
    bim_read_row_q <= bim_req.row;
    sc_read_q <= sc_req.valid && !sc_req.write && sc_rsp_i.gnt;
    sc_read_row_q <= sc_req.row;
    for (int t = 0; t < TageTables; t++) begin
      tage_read_q[t] <= tage_req[t].valid && !tage_req[t].write && tage_rsp_i[t].gnt;
      tage_read_row_q[t] <= tage_req[t].row;
    end
    for (int j = 0; j < IttageTables; j++) begin
      itt_read_q[j] <= itt_req[j].valid && !itt_req[j].write && itt_rsp_i[j].gnt;
      itt_read_row_q[j] <= itt_req[j].row;
    end
  end

  always_comb begin
    if (!first_q && btb_read_q) begin
      assume (btb_rsp_i.rdata_valid && btb_rsp_i.rdata_set == btb_read_set_q);
    end
    if (!first_q && bim_read_q) begin
      assume (bim_rsp_i.rdata_valid && bim_rsp_i.rdata_row == bim_read_row_q);
    end
    if (!first_q && sc_read_q) begin
      assume (sc_rsp_i.rdata_valid && sc_rsp_i.rdata_row == sc_read_row_q);
    end
    for (int t = 0; t < TageTables; t++) begin
      if (!first_q && tage_read_q[t]) begin
        assume (tage_rsp_i[t].rdata_valid && tage_rsp_i[t].rdata_row == tage_read_row_q[t]);
      end
    end
    for (int j = 0; j < IttageTables; j++) begin
      if (!first_q && itt_read_q[j]) begin
        assume (itt_rsp_i[j].rdata_valid && itt_rsp_i[j].rdata_row == itt_read_row_q[j]);
      end
    end
  end

  // Send decode updates that add a branch
  always_comb if (decode_valid_i) assume (decode_i.new_valid);

  // Leave the unchecked outputs open
  logic unused_outputs;
  assign unused_outputs = ^{region_upper, region_ctx, empty};

endmodule
