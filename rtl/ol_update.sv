// Update queue and training writes

module ol_update
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type btb_req_t = ol_btb_upd_req_t,
    parameter type btb_rsp_t = ol_btb_upd_rsp_t,
    parameter type bim_req_t = ol_bim_upd_req_t,
    parameter type bim_rsp_t = ol_bim_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,

    // Arriving updates
    input  logic       commit_valid_i,
    input  ol_update_t commit_i,
    input  logic       decode_valid_i,
    input  ol_update_t decode_i,
    output logic       commit_drop_o,
    output logic       decode_drop_o,

    // BTB training port and region lookup
    output btb_req_t    btb_req_o,
    input  btb_rsp_t    btb_rsp_i,
    output upper_t      region_upper_o,
    output ctx_id_t     region_ctx_o,
    input  logic        region_hit_i,
    input  region_idx_t region_idx_i,

    // Bimodal training port
    output bim_req_t bim_req_o,
    input  bim_rsp_t bim_rsp_i,

    // Status
    output logic              empty_o,
    output logic [CtxIds-1:0] ctx_in_use_o
);

endmodule
