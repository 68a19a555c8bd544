// Main BTB with region table

module ol_btb
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type upd_req_t = ol_btb_upd_req_t,
    parameter type upd_rsp_t = ol_btb_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      clear_i,
    input ol_sweep_t sweep_i,

    // S1 read, S2 result
    input  logic        rd_valid_i,
    input  pc_t         rd_pc_i,
    input  ctx_id_t     rd_ctx_i,
    output ol_btb_rsp_t rsp_o,

    // Training port
    input  upd_req_t upd_req_i,
    output upd_rsp_t upd_rsp_o,

    // Region lookup for the training write
    input  upper_t      region_upper_i,
    input  ctx_id_t     region_ctx_i,
    output logic        region_hit_o,
    output region_idx_t region_idx_o,

    // Micro-BTB coherence
    output logic     ubtb_inval_valid_o,
    output btb_set_t ubtb_inval_set_o,
    output btb_way_t ubtb_inval_way_o,

    // Trace and counted events
    output logic       wr_valid_o,
    output btb_set_t   wr_set_o,
    output btb_way_t   wr_way_o,
    output btb_entry_t wr_entry_o,
    output logic [3:0] read_count_o,
    output logic       write_o
);

endmodule
