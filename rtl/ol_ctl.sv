// Control, CSR registers and counters

module ol_ctl
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type csr_req_t = ol_csr_req_t,
    parameter type csr_rsp_t = ol_csr_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR port
    input  logic     csr_req_valid_i,
    output logic     csr_req_ready_o,
    input  csr_req_t csr_req_i,
    output logic     csr_rsp_valid_o,
    input  logic     csr_rsp_ready_i,
    output csr_rsp_t csr_rsp_o,

    // Back-end redirects taken
    input logic         redir_fire_i,
    input ol_redirect_t redir_i,

    // Pipeline and queue state
    input logic              pred_idle_i,
    input logic              update_empty_i,
    input logic [CtxIds-1:0] ftq_ctx_in_use_i,
    input logic [CtxIds-1:0] update_ctx_in_use_i,

    // Control outputs
    output ol_enable_t      enable_o,
    output logic            ready_o,
    output logic            hold_o,
    output ol_sweep_t       sweep_o,
    output ol_struct_mask_t clear_o,
    output ol_struct_mask_t discard_o,
    output ctx_id_t         ctx_o,
    output ol_struct_mask_t clk_en_o,

    // Counted events
    input ol_events_t events_i
);

endmodule
