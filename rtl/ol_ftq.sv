// Fetch target queue

module ol_ftq
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type fetch_req_t = ol_fetch_req_t,
    parameter type redirect_t = ol_redirect_t,
    parameter type resolve_t = ol_resolve_t,
    parameter type commit_t = ol_commit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic    ready_i,
    input ctx_id_t ctx_i,

    // Allocation at S1, S3 write, final write at S4
    output logic     alloc_ready_o,
    output ftq_id_t  alloc_id_o,
    input  logic     alloc_valid_i,
    input  ol_pred_t alloc_pred_i,
    input  logic     s3_valid_i,
    input  ftq_id_t  s3_id_i,
    input  ol_pred_t s3_pred_i,
    input  logic     final_valid_i,
    input  ftq_id_t  final_id_i,
    input  ol_pred_t final_pred_i,
    input  ol_meta_t final_meta_i,

    // Redirect sources and the flush broadcast
    input  ol_flush_t ovr_s3_i,
    input  ol_flush_t ovr_s4_i,
    input  logic      dec_redir_valid_i,
    input  redirect_t dec_redir_i,
    input  logic      dec_redir_ras_i,
    input  logic      redir_valid_i,
    output logic      redir_ready_o,
    input  redirect_t redir_i,
    input  pc_t       ras_restore_pc_i,
    output ol_flush_t flush_o,

    // Resolutions and commit
    input  logic [ResolvePorts-1:0]          resolve_valid_i,
    output logic                             resolve_ready_o,
    input  resolve_t [ResolvePorts-1:0]      resolve_i,
    input  logic [CommitWidth-1:0]           commit_valid_i,
    output logic                             commit_ready_o,
    input  commit_t [CommitWidth-1:0]        commit_i,

    // Fetch requests, kill and response tracking
    output logic             fetch_req_valid_o,
    input  logic             fetch_req_ready_i,
    output fetch_req_t       fetch_req_o,
    output logic             fetch_kill_o,
    input  logic             fetch_rsp_fire_i,
    output ftq_id_t          rsp_id_o,
    output logic             prefetch_valid_o,
    input  logic             prefetch_ready_i,
    output ol_prefetch_req_t prefetch_o,

    // Entry view for predecode
    input  ftq_id_t  view_id_i,
    output logic     view_final_o,
    output ol_pred_t view_pred_o,
    output ctx_id_t  view_ctx_o,
    output logic     view_next_valid_o,
    output pc_t      view_next_start_o,
    output ftq_id_t  head_o,

    // Training and retirement
    output logic       upd_valid_o,
    output ol_update_t upd_o,
    output logic       retire_valid_o,
    output ftq_id_t    retire_id_o,
    output logic [CtxIds-1:0] ctx_in_use_o,

    // Counted events
    output logic       ev_fetch_req_o,
    output logic       ev_override_s3_o,
    output logic       ev_override_s4_o,
    output logic       ev_misp_decode_o,
    output logic       ev_misp_cond_o,
    output logic       ev_misp_indirect_o,
    output logic       ev_misp_return_o,
    output logic       ev_misp_other_o,
    output logic [2:0] ev_commit_insns_o
);

endmodule
