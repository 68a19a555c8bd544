// Predecode and decode-time checks

module ol_predec
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type fetch_rsp_t = ol_fetch_rsp_t,
    parameter type redirect_t = ol_redirect_t,
    parameter type decode_t = ol_decode_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Flush broadcast
    input ol_flush_t flush_i,
    input pc_t       ras_restore_pc_i,

    // Fetch responses
    input  logic       rsp_valid_i,
    output logic       rsp_ready_o,
    input  fetch_rsp_t rsp_i,
    input  ftq_id_t    rsp_id_i,

    // FTQ entry view
    output ftq_id_t  view_id_o,
    input  logic     view_final_i,
    input  ol_pred_t view_pred_i,
    input  ctx_id_t  view_ctx_i,
    input  logic     view_next_valid_i,
    input  pc_t      view_next_start_i,

    // Decode redirect and decode-time training
    output logic       dec_redir_valid_o,
    output redirect_t  dec_redir_o,
    output logic       dec_redir_ras_o,
    output logic       upd_valid_o,
    output ol_update_t upd_o,

    // Instructions to the buffer
    output logic [PredecWidth-1:0]    out_valid_o,
    input  logic                      out_ready_i,
    output decode_t [PredecWidth-1:0] out_o
);

endmodule
