// Olifants-BPU top level

module ol_bpu
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type fetch_req_t = ol_fetch_req_t,
    parameter type fetch_rsp_t = ol_fetch_rsp_t,
    parameter type redirect_t = ol_redirect_t,
    parameter type resolve_t = ol_resolve_t,
    parameter type commit_t = ol_commit_t,
    parameter type decode_t = ol_decode_t,
    parameter type csr_req_t = ol_csr_req_t,
    parameter type csr_rsp_t = ol_csr_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input pc_t  reset_pc_i,

    // Back-end redirect
    input  logic      redir_valid_i,
    output logic      redir_ready_o,
    input  redirect_t redir_i,

    // Resolutions
    input  logic     [ResolvePorts-1:0] resolve_valid_i,
    output logic                        resolve_ready_o,
    input  resolve_t [ResolvePorts-1:0] resolve_i,

    // Commit
    input  logic    [CommitWidth-1:0] commit_valid_i,
    output logic                      commit_ready_o,
    input  commit_t [CommitWidth-1:0] commit_i,

    // Fetch
    output logic             fetch_req_valid_o,
    input  logic             fetch_req_ready_i,
    output fetch_req_t       fetch_req_o,
    output logic             fetch_kill_o,
    input  logic             fetch_rsp_valid_i,
    output logic             fetch_rsp_ready_o,
    input  fetch_rsp_t       fetch_rsp_i,
    output logic             prefetch_valid_o,
    input  logic             prefetch_ready_i,
    output ol_prefetch_req_t prefetch_o,

    // Decode
    output logic    [DecodeWidth-1:0] dec_valid_o,
    input  logic                      dec_ready_i,
    output decode_t [DecodeWidth-1:0] dec_o,

    // CSR port
    input  logic     csr_req_valid_i,
    output logic     csr_req_ready_o,
    input  csr_req_t csr_req_i,
    output logic     csr_rsp_valid_o,
    input  logic     csr_rsp_ready_i,
    output csr_rsp_t csr_rsp_o,

    // Verification trace
    output ol_trace_t trace_o
);

  // Control
  ol_enable_t enable;
  logic ready;
  logic hold;
  ol_sweep_t sweep;
  ol_struct_mask_t clear;
  ol_struct_mask_t discard;
  ctx_id_t ctx;
  logic reclaim;
  ctx_id_t reclaim_ctx;
  logic lpbuf_stop;
  ol_struct_mask_t clk_en;
  ol_events_t events;

  // Flush broadcast
  ol_flush_t flush;
  ol_flush_t redir_flush;
  ol_flush_t ovr_s3;
  ol_flush_t ovr_s4;
  pc_t ras_restore_pc;
  logic pred_idle;
  logic backend_take;
  logic flush_front;

  // Micro-BTB
  logic ubtb_lookup_valid;
  pc_t ubtb_lookup_pc;
  logic ubtb_lookup_hit;
  ubtb_idx_t ubtb_lookup_idx;
  ubtb_entry_t ubtb_lookup_entry;
  logic ubtb_s3_valid;
  pc_t ubtb_s3_pc;
  ctx_id_t ubtb_s3_ctx;
  logic ubtb_s3_btb_hit;
  btb_set_t ubtb_s3_set;
  btb_way_t ubtb_s3_way;
  blk_desc_t ubtb_s3_desc;
  logic [1:0] ubtb_s3_dir;
  logic region_write;
  logic ubtb_lookup_stale;
  logic ubtb_read;
  logic ubtb_write;

  // BTB
  logic btb_rd_valid;
  logic btb_rd_filtered;
  btb_way_t btb_rd_way;
  pc_t btb_rd_pc;
  ctx_id_t btb_rd_ctx;
  ol_btb_rsp_t btb_rsp;
  logic btb_way_hold;
  logic btb_touch_valid;
  btb_set_t btb_touch_set;
  btb_way_t btb_touch_way;
  logic s2_way_hold;
  ol_btb_upd_req_t btb_upd_req;
  ol_btb_upd_rsp_t btb_upd_rsp;
  upper_t region_upper;
  ctx_id_t region_ctx;
  logic region_hit;
  region_idx_t region_idx;
  logic btb_wr_valid;
  btb_set_t btb_wr_set;
  btb_way_t btb_wr_way;
  btb_entry_t btb_wr_entry;
  logic [3:0] btb_read_count;
  logic btb_write;

  // Direction predictor
  logic dir_rd_valid;
  logic dir_rd_filtered;
  pc_t dir_rd_pc;
  ol_ckpt_t dir_rd_ckpt;
  ol_dir_rsp_t dir_rsp;
  ol_bim_upd_req_t bim_upd_req;
  ol_bim_upd_rsp_t bim_upd_rsp;
  logic bim_wr_valid;
  sram_row_t bim_wr_row;
  logic [BimRowBits-1:0] bim_wr_pred;
  logic [BimHystRowBits-1:0] bim_wr_hyst;
  logic [2:0] bim_read_count;
  logic [1:0] bim_write_count;
  ol_tage_upd_req_t [TageTables-1:0] tage_upd_req;
  ol_tage_upd_rsp_t [TageTables-1:0] tage_upd_rsp;
  logic [TageTables-1:0] tage_wr_valid;
  logic [TageTables-1:0] tage_wr_aging;
  tage_row_t [TageTables-1:0] tage_wr_row;
  tage_line_t [TageTables-1:0] tage_wr_data;
  logic [3:0] tage_read_count;
  logic [2:0] tage_write_count;

  // Loop predictor and corrector
  logic loop_rd_valid;
  pc_t loop_rd_pc;
  ol_loop_rsp_t loop_rsp;
  logic loop_s3_valid;
  ftq_id_t loop_s3_id;
  ol_pred_t loop_s3_pred;
  loop_count_t [LoopEntries-1:0] loop_spec;
  logic loop_read;
  logic [LoopIdxBits:0] loop_write_count;
  logic sc_rd_valid;
  logic sc_rd_filtered;
  pc_t sc_rd_pc;
  sc_line_t sc_rdata;
  sc_thr_t sc_thr;
  ol_sc_upd_req_t sc_upd_req;
  ol_sc_upd_rsp_t sc_upd_rsp;
  logic sc_wr_valid;
  sram_row_t sc_wr_row;
  sc_line_t sc_wr_data;
  logic sc_read;
  logic sc_write;

  // Indirect tables
  logic itt_rd_valid;
  logic itt_rd_filtered;
  pc_t itt_rd_pc;
  ol_ckpt_t itt_rd_ckpt;
  ctx_id_t itt_rd_ctx;
  ol_itt_rsp_t itt_rsp;
  ol_itt_upd_req_t [IttageTables-1:0] itt_upd_req;
  ol_itt_upd_rsp_t [IttageTables-1:0] itt_upd_rsp;
  logic [IttageTables-1:0] itt_wr_valid;
  itt_row_t [IttageTables-1:0] itt_wr_row;
  itt_entry_t [IttageTables-1:0] itt_wr_data;
  logic [1:0] itt_read_count;
  logic [1:0] itt_write_count;

  // Return stack
  pc_t ras_top;
  ras_ptr_t ras_top_ptr;
  pc_t ras_top_value;
  ctx_id_t ras_top_ctx;
  pc_t ras_below;
  pc_t ras_deep;
  logic ras_s3_valid;
  ftq_id_t ras_s3_id;
  ras_op_t ras_s3_op;
  pc_t ras_s3_push;

  // History
  ol_ckpt_t hist_cur;
  logic [GhistUsedBits-1:0] ghist;
  logic hist_push_valid;
  ftq_id_t hist_push_id;
  logic [1:0] hist_push_cnt;
  logic [1:0] hist_push_bits;
  logic hist_path_push;
  logic [1:0] hist_path_bits;
  ol_ckpt_t hist_stage_ckpt;

  // FTQ
  logic ftq_alloc_ready;
  ftq_id_t ftq_alloc_id;
  logic ftq_alloc_valid;
  ol_pred_t ftq_alloc_pred;
  logic ftq_s3_valid;
  ftq_id_t ftq_s3_id;
  ol_pred_t ftq_s3_pred;
  logic ftq_final_valid;
  ftq_id_t ftq_final_id;
  ol_pred_t ftq_final_pred;
  ol_meta_t ftq_final_meta;
  logic fetch_rsp_fire;
  ftq_id_t rsp_id;
  ftq_id_t view_id;
  ftq_id_t view_next_id;
  logic view_final;
  ol_pred_t view_pred;
  ctx_id_t view_ctx;
  ol_lpbuf_mark_t view_mark;
  logic view_next_valid;
  pc_t view_next_start;
  ftq_id_t ftq_head;
  logic commit_upd_valid;
  logic commit_upd_replay;
  logic commit_upd_queue;
  ol_update_t commit_upd;
  logic retire_valid;
  ftq_id_t retire_id;
  logic [CtxIds-1:0] ftq_ctx_in_use;

  // Predecode and buffer
  logic dec_redir_valid;
  redirect_t dec_redir;
  logic dec_redir_ras;
  logic decode_upd_valid;
  ol_update_t decode_upd;
  logic [PredecWidth-1:0] predec_valid;
  logic predec_ready;
  logic ibuf_space;
  decode_t [PredecWidth-1:0] predec_out;
  logic [PredecWidth-1:0] predec_replay;

  // Loop buffer marks and storage
  ol_lpbuf_mark_t ftq_alloc_mark;
  ol_lpbuf_mark_t ftq_s3_mark;
  logic lpbuf_cap_valid;
  lpbuf_blk_t lpbuf_cap_index;
  blk_len_t lpbuf_cap_len;
  logic lpbuf_cap_ok;
  logic [BlockParcels-1:0][15:0] lpbuf_cap_parcels;
  lpbuf_blk_t lpbuf_rep_index;
  blk_len_t lpbuf_rep_len;
  logic lpbuf_rep_served;
  lpbuf_blk_t lpbuf_rep_load_idx;
  logic [BlockParcels:0][15:0] lpbuf_rep_load_data;
  logic predec_rsp_ready;

  // Back-end transfers of the previous cycle
  logic backend_redir_valid;
  redirect_t backend_redir;
  logic [ResolvePorts-1:0] backend_resolve_valid;
  resolve_t [ResolvePorts-1:0] backend_resolve;
  logic [CommitWidth-1:0] backend_commit_valid;
  commit_t [CommitWidth-1:0] backend_commit;

  // Update engine
  logic commit_drop;
  logic decode_drop;
  logic update_empty;
  logic update_hold;
  logic bim_silent;
  logic [TageTables-1:0] tage_silent;
  logic sc_silent;
  logic [IttageTables-1:0] itt_silent;
  logic [CtxIds-1:0] update_ctx_in_use;

  // Trace pieces
  logic trace_s1_valid;
  logic trace_s1_replay;
  ftq_id_t trace_s1_id;
  pc_t trace_s1_pc;
  logic trace_s1_ubtb_hit;
  pc_t trace_s1_next;
  logic [1:0] trace_s1_hist_cnt;
  logic [1:0] trace_s1_hist_bits;
  ras_ptr_t trace_final_ras_ptr;
  pc_t trace_final_ras_top;

  // Control and registers
  ol_ctl #(
      .Cfg      (Cfg),
      .csr_req_t(csr_req_t),
      .csr_rsp_t(csr_rsp_t)
  ) u_ctl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .csr_req_valid_i    (csr_req_valid_i),
      .csr_req_ready_o    (csr_req_ready_o),
      .csr_req_i          (csr_req_i),
      .csr_rsp_valid_o    (csr_rsp_valid_o),
      .csr_rsp_ready_i    (csr_rsp_ready_i),
      .csr_rsp_o          (csr_rsp_o),
      .redir_fire_i       (redir_valid_i && redir_ready_o),
      .redir_i            (redir_i),
      .pred_idle_i        (pred_idle),
      .update_empty_i     (update_empty),
      .ftq_ctx_in_use_i   (ftq_ctx_in_use),
      .update_ctx_in_use_i(update_ctx_in_use),
      .enable_o           (enable),
      .ready_o            (ready),
      .hold_o             (hold),
      .sweep_o            (sweep),
      .clear_o            (clear),
      .discard_o          (discard),
      .ctx_o              (ctx),
      .reclaim_o          (reclaim),
      .reclaim_ctx_o      (reclaim_ctx),
      .lpbuf_stop_o       (lpbuf_stop),
      .clk_en_o           (clk_en),
      .events_i           (events)
  );

  // Prediction pipeline
  ol_pred #(
      .Cfg(Cfg)
  ) u_pred (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .enable_i             (enable),
      .hold_i               (hold || update_hold),
      .reset_pc_i           (reset_pc_i),
      .ctx_i                (ctx),
      .lpbuf_stop_i         (lpbuf_stop),
      .idle_o               (pred_idle),
      .flush_i              (flush),
      .flush_front_i        (flush_front),
      .ras_restore_pc_i     (ras_restore_pc),
      .ovr_s3_o             (ovr_s3),
      .ovr_s4_o             (ovr_s4),
      .retire_valid_i       (retire_valid),
      .retire_id_i          (retire_id),
      .ubtb_lookup_valid_o  (ubtb_lookup_valid),
      .ubtb_lookup_pc_o     (ubtb_lookup_pc),
      .ubtb_lookup_hit_i    (ubtb_lookup_hit),
      .ubtb_lookup_idx_i    (ubtb_lookup_idx),
      .ubtb_lookup_entry_i  (ubtb_lookup_entry),
      .ubtb_lookup_stale_i  (ubtb_lookup_stale),
      .ubtb_s3_valid_o      (ubtb_s3_valid),
      .ubtb_s3_pc_o         (ubtb_s3_pc),
      .ubtb_s3_ctx_o        (ubtb_s3_ctx),
      .ubtb_s3_btb_hit_o    (ubtb_s3_btb_hit),
      .ubtb_s3_set_o        (ubtb_s3_set),
      .ubtb_s3_way_o        (ubtb_s3_way),
      .ubtb_s3_desc_o       (ubtb_s3_desc),
      .ubtb_s3_dir_o        (ubtb_s3_dir),
      .btb_rd_valid_o       (btb_rd_valid),
      .btb_rd_filtered_o    (btb_rd_filtered),
      .btb_rd_way_o         (btb_rd_way),
      .btb_rd_pc_o          (btb_rd_pc),
      .btb_rd_ctx_o         (btb_rd_ctx),
      .btb_rsp_i            (btb_rsp),
      .btb_way_hold_i       (btb_way_hold),
      .btb_wr_valid_i       (btb_wr_valid),
      .btb_wr_set_i         (btb_wr_set),
      .btb_region_write_i   (region_write),
      .btb_touch_valid_o    (btb_touch_valid),
      .btb_touch_set_o      (btb_touch_set),
      .btb_touch_way_o      (btb_touch_way),
      .dir_rd_valid_o       (dir_rd_valid),
      .dir_rd_filtered_o    (dir_rd_filtered),
      .dir_rd_pc_o          (dir_rd_pc),
      .dir_rsp_i            (dir_rsp),
      .loop_rd_valid_o      (loop_rd_valid),
      .loop_rd_pc_o         (loop_rd_pc),
      .loop_rsp_i           (loop_rsp),
      .loop_s3_valid_o      (loop_s3_valid),
      .loop_s3_id_o         (loop_s3_id),
      .loop_s3_pred_o       (loop_s3_pred),
      .sc_rd_valid_o        (sc_rd_valid),
      .sc_rd_filtered_o     (sc_rd_filtered),
      .sc_rd_pc_o           (sc_rd_pc),
      .sc_rdata_i           (sc_rdata),
      .sc_thr_i             (sc_thr),
      .itt_rd_valid_o       (itt_rd_valid),
      .itt_rd_filtered_o    (itt_rd_filtered),
      .itt_rd_pc_o          (itt_rd_pc),
      .itt_rd_ckpt_o        (itt_rd_ckpt),
      .itt_rd_ctx_o         (itt_rd_ctx),
      .itt_rsp_i            (itt_rsp),
      .ras_top_i            (ras_top),
      .ras_top_ptr_i        (ras_top_ptr),
      .ras_top_value_i      (ras_top_value),
      .ras_top_ctx_i        (ras_top_ctx),
      .ras_below_i          (ras_below),
      .ras_deep_i           (ras_deep),
      .ras_s3_valid_o       (ras_s3_valid),
      .ras_s3_id_o          (ras_s3_id),
      .ras_s3_op_o          (ras_s3_op),
      .ras_s3_push_o        (ras_s3_push),
      .hist_cur_i           (hist_cur),
      .hist_push_valid_o    (hist_push_valid),
      .hist_push_id_o       (hist_push_id),
      .hist_push_cnt_o      (hist_push_cnt),
      .hist_push_bits_o     (hist_push_bits),
      .hist_path_push_o     (hist_path_push),
      .hist_path_bits_o     (hist_path_bits),
      .hist_stage_ckpt_o    (hist_stage_ckpt),
      .ftq_alloc_ready_i    (ftq_alloc_ready),
      .ftq_alloc_id_i       (ftq_alloc_id),
      .ftq_alloc_valid_o    (ftq_alloc_valid),
      .ftq_alloc_pred_o     (ftq_alloc_pred),
      .ftq_alloc_mark_o     (ftq_alloc_mark),
      .ftq_s3_valid_o       (ftq_s3_valid),
      .ftq_s3_id_o          (ftq_s3_id),
      .ftq_s3_pred_o        (ftq_s3_pred),
      .ftq_s3_mark_o        (ftq_s3_mark),
      .ftq_final_valid_o    (ftq_final_valid),
      .ftq_final_id_o       (ftq_final_id),
      .ftq_final_pred_o     (ftq_final_pred),
      .ftq_final_meta_o     (ftq_final_meta),
      .trace_s1_valid_o     (trace_s1_valid),
      .trace_s1_replay_o    (trace_s1_replay),
      .trace_s1_id_o        (trace_s1_id),
      .trace_s1_pc_o        (trace_s1_pc),
      .trace_s1_ubtb_hit_o  (trace_s1_ubtb_hit),
      .trace_s1_next_o      (trace_s1_next),
      .trace_s1_hist_cnt_o  (trace_s1_hist_cnt),
      .trace_s1_hist_bits_o (trace_s1_hist_bits),
      .trace_s2_way_hold_o  (s2_way_hold),
      .trace_final_ras_ptr_o(trace_final_ras_ptr),
      .trace_final_ras_top_o(trace_final_ras_top)
  );

  // Take the S1 checkpoint for the direction read straight from the history
  assign dir_rd_ckpt = hist_cur;

  // Micro-BTB
  ol_ubtb #(
      .Cfg(Cfg)
  ) u_ubtb (
      .clk_i           (clk_i),
      .clk_en_i        (clk_en.ubtb),
      .rst_ni          (rst_ni),
      .enable_i        (enable.ubtb && enable.btb),
      .clear_i         (clear.ubtb || clear.btb || flush.fencei),
      .ctx_i           (ctx),
      .lookup_valid_i  (ubtb_lookup_valid),
      .lookup_pc_i     (ubtb_lookup_pc),
      .lookup_hit_o    (ubtb_lookup_hit),
      .lookup_idx_o    (ubtb_lookup_idx),
      .lookup_entry_o  (ubtb_lookup_entry),
      .lookup_stale_o  (ubtb_lookup_stale),
      .pending_valid_i (btb_upd_req.valid && btb_upd_req.write),
      .pending_set_i   (btb_upd_req.set),
      .pending_region_i(btb_upd_req.region_write),
      .s3_valid_i      (ubtb_s3_valid),
      .s3_pc_i         (ubtb_s3_pc),
      .s3_ctx_i        (ubtb_s3_ctx),
      .s3_btb_hit_i    (ubtb_s3_btb_hit),
      .s3_set_i        (ubtb_s3_set),
      .s3_way_i        (ubtb_s3_way),
      .s3_desc_i       (ubtb_s3_desc),
      .s3_dir_i        (ubtb_s3_dir),
      .inval_valid_i   (btb_wr_valid),
      .inval_set_i     (btb_wr_set),
      .region_write_i  (region_write),
      .reclaim_i       (reclaim),
      .reclaim_ctx_i   (reclaim_ctx),
      .read_o          (ubtb_read),
      .write_o         (ubtb_write)
  );

  // BTB
  // Way prediction follows CTRL.WAYPRED, and ol_pred holds S2 for the second read of a way miss
  ol_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i         (clk_i),
      .clk_en_i      (clk_en.btb),
      .rst_ni        (rst_ni),
      .enable_i      (enable.btb),
      .waypred_i     (enable.waypred),
      .filter_i      (enable.filter),
      .clear_i       (clear.btb),
      .sweep_i       (sweep),
      .reclaim_i     (reclaim),
      .reclaim_ctx_i (reclaim_ctx),
      .rd_valid_i    (btb_rd_valid),
      .rd_filtered_i (btb_rd_filtered),
      .rd_way_i      (btb_rd_way),
      .rd_pc_i       (btb_rd_pc),
      .rd_ctx_i      (btb_rd_ctx),
      .rsp_o         (btb_rsp),
      .touch_valid_i (btb_touch_valid),
      .touch_set_i   (btb_touch_set),
      .touch_way_i   (btb_touch_way),
      .way_hold_o    (btb_way_hold),
      .hold_cancel_i (btb_way_hold && flush.valid),
      .upd_req_i     (btb_upd_req),
      .upd_rsp_o     (btb_upd_rsp),
      .region_upper_i(region_upper),
      .region_ctx_i  (region_ctx),
      .region_hit_o  (region_hit),
      .region_idx_o  (region_idx),
      .region_write_o(region_write),
      .wr_valid_o    (btb_wr_valid),
      .wr_way_o      (btb_wr_way),
      .read_count_o  (btb_read_count),
      .write_o       (btb_write)
  );

  // Direction predictor
  ol_tage #(
      .Cfg(Cfg)
  ) u_tage (
      .clk_i             (clk_i),
      .clk_en_i          (clk_en.tage),
      .rst_ni            (rst_ni),
      .enable_i          (enable.tage),
      .filter_i          (enable.filter),
      .sweep_i           (sweep),
      .rd_valid_i        (dir_rd_valid),
      .rd_filtered_i     (dir_rd_filtered),
      .rd_pc_i           (dir_rd_pc),
      .rd_ckpt_i         (dir_rd_ckpt),
      .rsp_o             (dir_rsp),
      .upd_req_i         (bim_upd_req),
      .upd_rsp_o         (bim_upd_rsp),
      .tage_upd_req_i    (tage_upd_req),
      .tage_upd_rsp_o    (tage_upd_rsp),
      .read_count_o      (bim_read_count),
      .write_count_o     (bim_write_count),
      .tage_read_count_o (tage_read_count),
      .tage_write_count_o(tage_write_count)
  );

  // Loop predictor and corrector
  ol_sc_loop #(
      .Cfg(Cfg)
  ) u_sc_loop (
      .clk_i(clk_i),
      .loop_clk_en_i(clk_en.loop),
      .sc_clk_en_i(clk_en.sc),
      .rst_ni(rst_ni),
      .loop_enable_i(enable.loop),
      .sc_enable_i(enable.sc),
      .sc_filter_i(enable.filter),
      .sweep_i(sweep),
      .loop_clear_i(clear.loop),
      .sc_clear_i(clear.sc),
      .loop_rd_valid_i(loop_rd_valid),
      .loop_rd_pc_i(loop_rd_pc),
      .loop_rsp_o(loop_rsp),
      .loop_s3_valid_i(loop_s3_valid),
      .loop_s3_id_i(loop_s3_id),
      .loop_s3_pred_i(loop_s3_pred),
      .redir_flush_i(redir_flush),
      .ovr_s4_i(ovr_s4),
      .ovr_s3_i(ovr_s3),
      .flush_i(flush),
      .retire_valid_i(retire_valid),
      .retire_id_i(retire_id),
      .commit_upd_valid_i(commit_upd_valid),
      .commit_upd_i(commit_upd),
      .sc_rd_valid_i(sc_rd_valid),
      .sc_rd_filtered_i(sc_rd_filtered),
      .sc_rd_pc_i(sc_rd_pc),
      .sc_rdata_o(sc_rdata),
      .sc_thr_o(sc_thr),
      .sc_upd_req_i(sc_upd_req),
      .sc_upd_rsp_o(sc_upd_rsp),
      .loop_spec_o(loop_spec),
      .sc_wr_valid_o(sc_wr_valid),
      .sc_wr_row_o(sc_wr_row),
      .sc_wr_data_o(sc_wr_data),
      .loop_read_o(loop_read),
      .loop_write_count_o(loop_write_count),
      .sc_read_o(sc_read),
      .sc_write_o(sc_write)
  );

  // Indirect tables
  ol_ittage #(
      .Cfg(Cfg)
  ) u_ittage (
      .clk_i(clk_i),
      .clk_en_i(clk_en.ittage),
      .rst_ni(rst_ni),
      .enable_i(enable.ittage),
      .filter_i(enable.filter),
      .sweep_i(sweep),
      .rd_valid_i(itt_rd_valid),
      .rd_filtered_i(itt_rd_filtered),
      .rd_pc_i(itt_rd_pc),
      .rd_ckpt_i(itt_rd_ckpt),
      .rd_ctx_i(itt_rd_ctx),
      .rsp_o(itt_rsp),
      .upd_req_i(itt_upd_req),
      .upd_rsp_o(itt_upd_rsp),
      .read_count_o(itt_read_count),
      .write_count_o(itt_write_count)
  );

  // Return stack
  ol_ras #(
      .Cfg       (Cfg),
      .redirect_t(redirect_t)
  ) u_ras (
      .clk_i          (clk_i),
      .clk_en_i       (clk_en.ras),
      .rst_ni         (rst_ni),
      .enable_i       (enable.ras),
      .clear_i        (clear.ras),
      .ctx_i          (ctx),
      .reclaim_i      (reclaim),
      .reclaim_ctx_i  (reclaim_ctx),
      .top_o          (ras_top),
      .top_ptr_o      (ras_top_ptr),
      .top_value_o    (ras_top_value),
      .top_ctx_o      (ras_top_ctx),
      .below_o        (ras_below),
      .deep_o         (ras_deep),
      .s3_valid_i     (ras_s3_valid),
      .s3_id_i        (ras_s3_id),
      .s3_op_i        (ras_s3_op),
      .s3_push_i      (ras_s3_push),
      .backend_valid_i(backend_take),
      .backend_redir_i(backend_redir),
      .decode_valid_i (dec_redir_valid),
      .decode_redir_i (dec_redir),
      .ovr_s4_i       (ovr_s4),
      .flush_i        (flush),
      .restore_pc_o   (ras_restore_pc),
      .retire_valid_i (retire_valid),
      .retire_id_i    (retire_id)
  );

  // History
  ol_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (sweep.valid && sweep.row == '0 && !ready),
      .cur_o             (hist_cur),
      .ghist_o           (ghist),
      .push_valid_i      (hist_push_valid),
      .push_id_i         (hist_push_id),
      .push_cnt_i        (hist_push_cnt),
      .push_bits_i       (hist_push_bits),
      .path_push_i       (hist_path_push),
      .path_bits_i       (hist_path_bits),
      .redir_read_valid_i(redir_valid_i && redir_ready_o),
      .redir_read_id_i   (redir_i.id),
      .redir_flush_i     (redir_flush),
      .ovr_s4_i          (ovr_s4),
      .ovr_s3_i          (ovr_s3),
      .flush_i           (flush),
      .stage_ckpt_i      (hist_stage_ckpt)
  );

  // Back-end port registers
  ol_backend_reg #(
      .redirect_t(redirect_t),
      .resolve_t (resolve_t),
      .commit_t  (commit_t)
  ) u_backend_reg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_i        (ready),
      .redir_valid_i  (redir_valid_i),
      .redir_ready_o  (redir_ready_o),
      .redir_i        (redir_i),
      .resolve_valid_i(resolve_valid_i),
      .resolve_ready_o(resolve_ready_o),
      .resolve_i      (resolve_i),
      .commit_valid_i (commit_valid_i),
      .commit_ready_o (commit_ready_o),
      .commit_i       (commit_i),
      .redir_valid_o  (backend_redir_valid),
      .redir_o        (backend_redir),
      .resolve_valid_o(backend_resolve_valid),
      .resolve_o      (backend_resolve),
      .commit_valid_o (backend_commit_valid),
      .commit_o       (backend_commit)
  );

  // Take the redirects ahead of the FTQ's flush select
  // A registered back-end redirect always wins and a decode redirect outranks both overrides, so
  // the return stack and the S3 stage need not wait for the override decisions.
  assign backend_take = backend_redir_valid && ready;
  assign flush_front  = backend_take || dec_redir_valid;

  // Fetch target queue
  ol_ftq #(
      .Cfg        (Cfg),
      .fetch_req_t(fetch_req_t),
      .redirect_t (redirect_t),
      .resolve_t  (resolve_t),
      .commit_t   (commit_t)
  ) u_ftq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (ready),
      .ctx_i             (ctx),
      .alloc_ready_o     (ftq_alloc_ready),
      .alloc_id_o        (ftq_alloc_id),
      .alloc_valid_i     (ftq_alloc_valid),
      .alloc_pred_i      (ftq_alloc_pred),
      .s3_valid_i        (ftq_s3_valid),
      .s3_id_i           (ftq_s3_id),
      .s3_pred_i         (ftq_s3_pred),
      .final_valid_i     (ftq_final_valid),
      .final_id_i        (ftq_final_id),
      .final_pred_i      (ftq_final_pred),
      .final_meta_i      (ftq_final_meta),
      .alloc_mark_i      (ftq_alloc_mark),
      .s3_mark_i         (ftq_s3_mark),
      .ovr_s3_i          (ovr_s3),
      .ovr_s4_i          (ovr_s4),
      .dec_redir_valid_i (dec_redir_valid),
      .dec_redir_i       (dec_redir),
      .dec_redir_ras_i   (dec_redir_ras),
      .redir_valid_i     (backend_redir_valid),
      .redir_i           (backend_redir),
      .ras_restore_pc_i  (ras_restore_pc),
      .redir_flush_o     (redir_flush),
      .flush_o           (flush),
      .resolve_valid_i   (backend_resolve_valid),
      .resolve_i         (backend_resolve),
      .commit_valid_i    (backend_commit_valid),
      .commit_i          (backend_commit),
      .fetch_req_valid_o (fetch_req_valid_o),
      .fetch_req_ready_i (fetch_req_ready_i),
      .fetch_req_o       (fetch_req_o),
      .fetch_kill_o      (fetch_kill_o),
      .fetch_rsp_fire_i  (fetch_rsp_fire),
      .rsp_id_o          (rsp_id),
      .prefetch_valid_o  (prefetch_valid_o),
      .prefetch_ready_i  (prefetch_ready_i),
      .prefetch_o        (prefetch_o),
      .view_id_i         (view_id),
      .view_next_id_i    (view_next_id),
      .view_final_o      (view_final),
      .view_pred_o       (view_pred),
      .view_ctx_o        (view_ctx),
      .view_mark_o       (view_mark),
      .view_next_valid_o (view_next_valid),
      .view_next_start_o (view_next_start),
      .head_o            (ftq_head),
      .upd_valid_o       (commit_upd_valid),
      .upd_replay_o      (commit_upd_replay),
      .upd_o             (commit_upd),
      .retire_valid_o    (retire_valid),
      .retire_id_o       (retire_id),
      .ctx_in_use_o      (ftq_ctx_in_use),
      .ev_fetch_req_o    (events.fetch_req),
      .ev_override_s3_o  (events.override_s3),
      .ev_override_s4_o  (events.override_s4),
      .ev_misp_decode_o  (events.mispredict_decode),
      .ev_misp_cond_o    (events.mispredict_cond),
      .ev_misp_indirect_o(events.mispredict_indirect),
      .ev_misp_return_o  (events.mispredict_return),
      .ev_misp_other_o   (events.mispredict_other),
      .ev_commit_insns_o (events.commit_insns)
  );

  // Responses are taken only outside a kill cycle
  assign fetch_rsp_ready_o = predec_rsp_ready && !fetch_kill_o && ready;
  assign fetch_rsp_fire = fetch_rsp_valid_i && fetch_rsp_ready_o;

  // Predecode
  ol_predec #(
      .Cfg        (Cfg),
      .fetch_rsp_t(fetch_rsp_t),
      .redirect_t (redirect_t),
      .decode_t   (decode_t)
  ) u_predec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .redir_flush_i    (redir_flush),
      .ovr_s4_i         (ovr_s4),
      .ovr_s3_i         (ovr_s3),
      .flush_i          (flush),
      .ras_restore_pc_i (ras_restore_pc),
      .rsp_valid_i      (fetch_rsp_valid_i && !fetch_kill_o && ready),
      .rsp_ready_o      (predec_rsp_ready),
      .rsp_i            (fetch_rsp_i),
      .rsp_id_i         (rsp_id),
      .view_id_o        (view_id),
      .view_next_id_o   (view_next_id),
      .view_final_i     (view_final),
      .view_pred_i      (view_pred),
      .view_ctx_i       (view_ctx),
      .view_mark_i      (view_mark),
      .view_next_valid_i(view_next_valid),
      .view_next_start_i(view_next_start),
      .dec_redir_valid_o(dec_redir_valid),
      .dec_redir_o      (dec_redir),
      .dec_redir_ras_o  (dec_redir_ras),
      .upd_valid_o      (decode_upd_valid),
      .upd_o            (decode_upd),
      .cap_valid_o      (lpbuf_cap_valid),
      .cap_index_o      (lpbuf_cap_index),
      .cap_len_o        (lpbuf_cap_len),
      .cap_ok_o         (lpbuf_cap_ok),
      .cap_parcels_o    (lpbuf_cap_parcels),
      .rep_index_o      (lpbuf_rep_index),
      .rep_len_o        (lpbuf_rep_len),
      .rep_served_i     (lpbuf_rep_served),
      .rep_load_idx_o   (lpbuf_rep_load_idx),
      .rep_load_data_i  (lpbuf_rep_load_data),
      .out_valid_o      (predec_valid),
      .out_ready_i      (predec_ready),
      .out_space_i      (ibuf_space),
      .out_o            (predec_out),
      .out_replay_o     (predec_replay)
  );

  // Loop buffer storage
  ol_lpbuf #(
      .Cfg(Cfg)
  ) u_lpbuf (
      .clk_i          (clk_i),
      .store_clk_en_i (clk_en.lpbuf),
      .rst_ni         (rst_ni),
      .enable_i       (enable.lpbuf),
      .clear_i        (clear.lpbuf || flush.fencei),
      .cap_valid_i    (lpbuf_cap_valid),
      .cap_index_i    (lpbuf_cap_index),
      .cap_len_i      (lpbuf_cap_len),
      .cap_ok_i       (lpbuf_cap_ok),
      .cap_parcels_i  (lpbuf_cap_parcels),
      .rep_index_i    (lpbuf_rep_index),
      .rep_len_i      (lpbuf_rep_len),
      .rep_served_o   (lpbuf_rep_served),
      .rep_load_idx_i (lpbuf_rep_load_idx),
      .rep_load_data_o(lpbuf_rep_load_data)
  );

  // Hold predecode in a flush cycle here, so the flush does not pass through the buffer
  // The flush valid is formed here from the terms the FTQ ORs, so the late S3 override valid
  // reaches predecode without crossing the FTQ block.
  assign predec_ready = ibuf_space && !flush_front && !ovr_s4.valid && !ovr_s3.valid;

  // Instruction buffer and decode port
  ol_ibuf #(
      .Cfg       (Cfg),
      .redirect_t(redirect_t),
      .decode_t  (decode_t)
  ) u_ibuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .backend_valid_i (backend_take),
      .backend_redir_i (backend_redir),
      .head_i          (ftq_head),
      .in_valid_i      (predec_valid),
      .in_ready_o      (ibuf_space),
      .in_i            (predec_out),
      .in_replay_i     (predec_replay),
      .dec_valid_o     (dec_valid_o),
      .dec_ready_i     (dec_ready_i),
      .dec_o           (dec_o),
      .ev_lpbuf_insns_o(events.lpbuf_insns)
  );

  // A replayed block trains only the loop predictor, so its update never enters the queue
  assign commit_upd_queue = commit_upd_valid && !commit_upd_replay;

  // Update engine
  ol_update #(
      .Cfg(Cfg)
  ) u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable),
      .discard_i     (discard),
      .sweep_i       (sweep),
      .commit_valid_i(commit_upd_queue),
      .commit_i      (commit_upd),
      .decode_valid_i(decode_upd_valid),
      .decode_i      (decode_upd),
      .commit_drop_o (commit_drop),
      .decode_drop_o (decode_drop),
      .btb_req_o     (btb_upd_req),
      .btb_rsp_i     (btb_upd_rsp),
      .region_upper_o(region_upper),
      .region_ctx_o  (region_ctx),
      .region_hit_i  (region_hit),
      .region_idx_i  (region_idx),
      .bim_req_o     (bim_upd_req),
      .bim_rsp_i     (bim_upd_rsp),
      .tage_req_o    (tage_upd_req),
      .tage_rsp_i    (tage_upd_rsp),
      .sc_req_o      (sc_upd_req),
      .sc_rsp_i      (sc_upd_rsp),
      .itt_req_o     (itt_upd_req),
      .itt_rsp_i     (itt_upd_rsp),
      .hold_o        (update_hold),
      .bim_silent_o  (bim_silent),
      .tage_silent_o (tage_silent),
      .sc_silent_o   (sc_silent),
      .itt_silent_o  (itt_silent),
      .empty_o       (update_empty),
      .ctx_in_use_o  (update_ctx_in_use)
  );

  // Take the set and entry of a BTB write from the request, which the BTB writes unchanged
  assign btb_wr_set   = btb_upd_req.set;
  assign btb_wr_entry = btb_upd_req.entry;

  // Take the training writes of the trace from the requests and grants
  always_comb begin
    bim_wr_valid = bim_upd_req.valid && bim_upd_req.write && bim_upd_rsp.gnt;
    bim_wr_row   = bim_upd_req.row;
    bim_wr_pred  = bim_upd_req.pred;
    bim_wr_hyst  = bim_upd_req.hyst;
    for (int t = 0; t < TageTables; t++) begin
      tage_wr_valid[t] = tage_upd_req[t].valid && tage_upd_req[t].write && tage_upd_rsp[t].gnt;
      tage_wr_aging[t] = tage_wr_valid[t] && tage_upd_req[t].aging;
      tage_wr_row[t]   = tage_upd_req[t].row;
      tage_wr_data[t]  = tage_upd_req[t].wdata;
    end
    for (int j = 0; j < IttageTables; j++) begin
      itt_wr_valid[j] = itt_upd_req[j].valid && itt_upd_req[j].write && itt_upd_rsp[j].gnt;
      itt_wr_row[j]   = itt_upd_req[j].row;
      itt_wr_data[j]  = itt_upd_req[j].wdata;
    end
  end

  // Counted events
  // The BTB, bimodal, tagged-table and indirect-table counts come registered from their units,
  // and ol_ctl counts them one cycle late.
  assign events.ubtb_read = ubtb_read;
  assign events.btb_read = btb_read_count;
  assign events.bim_read = bim_read_count;
  assign events.tage_read = tage_read_count;
  assign events.sc_read = {1'b0, sc_read};
  assign events.loop_read = loop_read;
  assign events.ittage_read = {1'b0, itt_read_count};
  assign events.ubtb_write = ubtb_write;
  assign events.btb_write = btb_write;
  assign events.bim_write = bim_write_count;
  assign events.tage_write = tage_write_count;
  assign events.sc_write = sc_write;
  assign events.loop_write = loop_write_count;
  assign events.ittage_write = itt_write_count;
  assign events.update_drop = {1'b0, commit_drop} + {1'b0, decode_drop};

  // Verification trace
  ol_trace_t trace;

  always_comb begin
    trace = '0;
    trace.s1_valid = trace_s1_valid;
    trace.s1_id = trace_s1_id;
    trace.s1_pc = trace_s1_pc;
    trace.s1_ubtb_hit = trace_s1_ubtb_hit;
    trace.s1_next = trace_s1_next;
    trace.s1_hist_cnt = trace_s1_hist_cnt;
    trace.s1_hist_bits = trace_s1_hist_bits;
    trace.s1_ghist = ghist;
    trace.s1_path = hist_cur.path;
    trace.s1_replay = trace_s1_replay;
    trace.s2_way_hold = s2_way_hold;
    trace.final_valid = ftq_final_valid;
    trace.final_id = ftq_final_id;
    trace.final_pred = ftq_final_pred;
    trace.final_ras_ptr = trace_final_ras_ptr;
    trace.final_ras_top = trace_final_ras_top;
    trace.flush = flush;
    trace.upd_commit_valid = commit_upd_queue;
    trace.upd_commit_drop = commit_drop;
    trace.upd_commit = commit_upd;
    trace.upd_decode_valid = decode_upd_valid;
    trace.upd_decode_drop = decode_drop;
    trace.upd_decode = decode_upd;
    trace.btb_wr_valid = btb_wr_valid;
    trace.btb_wr_set = btb_wr_set;
    trace.btb_wr_entry = btb_wr_entry;
    trace.btb_offer_valid = btb_upd_req.valid && btb_upd_req.write;
    trace.btb_offer_set = btb_upd_req.set;
    trace.btb_offer_region = btb_upd_req.region_write;
    trace.bim_wr_valid = bim_wr_valid;
    trace.bim_wr_row = bim_wr_row;
    trace.bim_wr_pred = bim_wr_pred;
    trace.bim_wr_hyst = bim_wr_hyst;
    trace.tage_wr_valid = tage_wr_valid;
    trace.tage_wr_aging = tage_wr_aging;
    trace.tage_wr_row = tage_wr_row;
    trace.tage_wr_data = tage_wr_data;
    trace.retire_valid = retire_valid;
    trace.retire_id = retire_id;
    trace.bim_silent = bim_silent;
    trace.tage_silent = tage_silent;
    trace.sc_silent = sc_silent;
    trace.itt_silent = itt_silent;
    trace.final_meta = ftq_final_meta;
    trace.sc_wr_valid = sc_wr_valid;
    trace.sc_wr_row = sc_wr_row;
    trace.sc_wr_data = sc_wr_data;
    trace.sc_thr = sc_thr;
    trace.itt_wr_valid = itt_wr_valid;
    trace.itt_wr_row = itt_wr_row;
    trace.itt_wr_data = itt_wr_data;
    trace.loop_spec = loop_spec;
  end

  // Report each cycle in the next
  ol_trace_t trace_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q <= '0;
      trace_q.sc_thr <= sc_thr_t'(ScThrReset);
    end else begin
      trace_q <= trace;
    end
  end

  // Take the way of a BTB write from the BTB, which registers it already
  always_comb begin
    trace_o = trace_q;
    trace_o.btb_wr_way = btb_wr_way;
  end

  // Assertions
`ifndef SYNTHESIS
  BackendBroadcastNext_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_valid_i && redir_ready_o |=> flush.valid && flush.src == SRC_BACKEND &&
      flush.id == $past(
      redir_i.id
  ) && flush.next == $past(
      redir_i.target
  ));
  BackendRestartNext_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      flush.valid && flush.src == SRC_BACKEND
  ) && !flush.valid && !hold && !update_hold &&
      ftq_alloc_ready |-> trace_s1_valid && trace_s1_pc == $past(
      flush.next
  ));
  FlushValidAround_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush.valid == (flush_front || ovr_s4.valid || ovr_s3.valid));
`endif

endmodule
