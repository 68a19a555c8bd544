// Loop predictor and statistical corrector

module ol_sc_loop
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type sc_req_t = ol_sc_upd_req_t,
    parameter type sc_rsp_t = ol_sc_upd_rsp_t
) (
    input logic clk_i,
    input logic loop_clk_en_i,
    input logic sc_clk_en_i,
    input logic rst_ni,

    // Controls
    input logic      loop_enable_i,
    input logic      sc_enable_i,
    input logic      sc_filter_i,
    input ol_sweep_t sweep_i,
    input logic      loop_clear_i,
    input logic      sc_clear_i,

    // Loop lookup in S2, result in S3
    input  logic         loop_rd_valid_i,
    input  pc_t          loop_rd_pc_i,
    output ol_loop_rsp_t loop_rsp_o,

    // Loop record of the block in S3
    input logic     loop_s3_valid_i,
    input ftq_id_t  loop_s3_id_i,
    input ol_pred_t loop_s3_pred_i,

    // Record rewrite or removal
    input ol_flush_t flush_i,

    // Retire and training
    input logic       retire_valid_i,
    input ftq_id_t    retire_id_i,
    input logic       commit_upd_valid_i,
    input ol_update_t commit_upd_i,

    // Corrector read in S2, data in S3
    input  logic     sc_rd_valid_i,
    input  logic     sc_rd_filtered_i,
    input  pc_t      sc_rd_pc_i,
    output sc_line_t sc_rdata_o,
    output sc_thr_t  sc_thr_o,

    // Corrector training port
    input  sc_req_t sc_upd_req_i,
    output sc_rsp_t sc_upd_rsp_o,

    // Trace and counted events
    output loop_count_t [LoopEntries-1:0] loop_spec_o,
    output logic                          sc_wr_valid_o,
    output sram_row_t                     sc_wr_row_o,
    output sc_line_t                      sc_wr_data_o,
    output logic                          loop_read_o,
    output logic        [  LoopIdxBits:0] loop_write_count_o,
    output logic                          sc_read_o,
    output logic                          sc_write_o
);

  // Gate the loop predictor and corrector clocks
  logic loop_clk;
  logic sc_clk;

  ol_clock_gate u_loop_clock_gate (
      .clk_i    (clk_i),
      .en_i     (loop_clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (loop_clk)
  );

  ol_clock_gate u_sc_clock_gate (
      .clk_i    (clk_i),
      .en_i     (sc_clk_en_i),
      .test_en_i(1'b0),
      .clk_o    (sc_clk)
  );

  ol_loop #(
      .Cfg(Cfg)
  ) u_loop (
      .clk_i         (loop_clk),
      .rst_ni        (rst_ni),
      .enable_i      (loop_enable_i),
      .clear_i       (loop_clear_i),
      .rd_valid_i    (loop_rd_valid_i),
      .rd_pc_i       (loop_rd_pc_i),
      .rsp_o         (loop_rsp_o),
      .s3_valid_i    (loop_s3_valid_i),
      .s3_id_i       (loop_s3_id_i),
      .s3_pred_i     (loop_s3_pred_i),
      .flush_i       (flush_i),
      .retire_valid_i(retire_valid_i),
      .retire_id_i   (retire_id_i),
      .upd_valid_i   (commit_upd_valid_i),
      .upd_i         (commit_upd_i),
      .spec_o        (loop_spec_o),
      .read_o        (loop_read_o),
      .write_count_o (loop_write_count_o)
  );

  ol_sc #(
      .Cfg     (Cfg),
      .sc_req_t(sc_req_t),
      .sc_rsp_t(sc_rsp_t)
  ) u_sc (
      .clk_i         (sc_clk),
      .rst_ni        (rst_ni),
      .enable_i      (sc_enable_i),
      .filter_i      (sc_filter_i),
      .sweep_i       (sweep_i),
      .clear_i       (sc_clear_i),
      .rd_valid_i    (sc_rd_valid_i),
      .rd_filtered_i (sc_rd_filtered_i),
      .rd_pc_i       (sc_rd_pc_i),
      .rdata_o       (sc_rdata_o),
      .retire_valid_i(retire_valid_i),
      .upd_valid_i   (commit_upd_valid_i),
      .upd_i         (commit_upd_i),
      .thr_o         (sc_thr_o),
      .upd_req_i     (sc_upd_req_i),
      .upd_rsp_o     (sc_upd_rsp_o),
      .wr_valid_o    (sc_wr_valid_o),
      .wr_row_o      (sc_wr_row_o),
      .wr_data_o     (sc_wr_data_o),
      .read_o        (sc_read_o),
      .write_o       (sc_write_o)
  );

endmodule
