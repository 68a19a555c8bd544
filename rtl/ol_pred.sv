// Prediction pipeline S1 to S4

module ol_pred
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input ol_enable_t enable_i,
    input logic       hold_i,
    input pc_t        reset_pc_i,
    input ctx_id_t    ctx_i,
    output logic      idle_o,

    // Flush broadcast and override requests
    input  ol_flush_t flush_i,
    input  pc_t       ras_restore_pc_i,
    output ol_flush_t ovr_s3_o,
    output ol_flush_t ovr_s4_o,

    // Micro-BTB
    output logic        ubtb_lookup_valid_o,
    output pc_t         ubtb_lookup_pc_o,
    input  logic        ubtb_lookup_hit_i,
    input  ubtb_idx_t   ubtb_lookup_idx_i,
    input  ubtb_entry_t ubtb_lookup_entry_i,
    output logic        ubtb_s3_valid_o,
    output pc_t         ubtb_s3_pc_o,
    output ctx_id_t     ubtb_s3_ctx_o,
    output logic        ubtb_s3_btb_hit_o,
    output btb_set_t    ubtb_s3_set_o,
    output btb_way_t    ubtb_s3_way_o,
    output blk_desc_t   ubtb_s3_desc_o,
    output logic [1:0]  ubtb_s3_dir_o,

    // BTB
    output logic        btb_rd_valid_o,
    output pc_t         btb_rd_pc_o,
    output ctx_id_t     btb_rd_ctx_o,
    input  ol_btb_rsp_t btb_rsp_i,

    // Direction predictor
    output logic        dir_rd_valid_o,
    output pc_t         dir_rd_pc_o,
    output ol_ckpt_t    dir_rd_ckpt_o,
    input  ol_dir_rsp_t dir_rsp_i,

    // Return stack
    input  pc_t      ras_top_i,
    input  ras_ptr_t ras_top_ptr_i,
    output logic     ras_s3_valid_o,
    output ftq_id_t  ras_s3_id_o,
    output ras_op_t  ras_s3_op_o,
    output pc_t      ras_s3_push_o,

    // History
    input  ol_ckpt_t   hist_cur_i,
    output logic       hist_push_valid_o,
    output ftq_id_t    hist_push_id_o,
    output logic [1:0] hist_push_cnt_o,
    output logic [1:0] hist_push_bits_o,
    output logic       hist_path_push_o,
    output logic [1:0] hist_path_bits_o,
    output ol_ckpt_t   hist_stage_ckpt_o,

    // FTQ
    input  logic     ftq_alloc_ready_i,
    input  ftq_id_t  ftq_alloc_id_i,
    output logic     ftq_alloc_valid_o,
    output ol_pred_t ftq_alloc_pred_o,
    output logic     ftq_s3_valid_o,
    output ftq_id_t  ftq_s3_id_o,
    output ol_pred_t ftq_s3_pred_o,
    output logic     ftq_final_valid_o,
    output ftq_id_t  ftq_final_id_o,
    output ol_pred_t ftq_final_pred_o,
    output ol_meta_t ftq_final_meta_o,

    // Trace
    output logic       trace_s1_valid_o,
    output ftq_id_t    trace_s1_id_o,
    output pc_t        trace_s1_pc_o,
    output logic       trace_s1_ubtb_hit_o,
    output pc_t        trace_s1_next_o,
    output logic [1:0] trace_s1_hist_cnt_o,
    output logic [1:0] trace_s1_hist_bits_o,
    output ras_ptr_t   trace_final_ras_ptr_o,
    output pc_t        trace_final_ras_top_o
);

endmodule
