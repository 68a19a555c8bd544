// Top-level testbench wrapper

module tb_top
  import ol_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [37:0] reset_pc_i,

    // Back-end redirect
    input  logic        redir_valid_i,
    output logic        redir_ready_o,
    input  logic [ 5:0] redir_id_i,
    input  logic [ 3:0] redir_off_i,
    input  logic        redir_rvc_i,
    input  logic [ 2:0] redir_kind_i,
    input  logic        redir_taken_i,
    input  logic        redir_cut_before_i,
    input  logic [37:0] redir_target_i,
    input  logic [ 1:0] redir_cause_i,
    input  logic [ 1:0] redir_priv_i,
    input  logic [15:0] redir_asid_i,

    // Resolutions
    output logic        resolve_ready_o,
    input  logic        resolve0_valid_i,
    input  logic [ 5:0] resolve0_id_i,
    input  logic [ 3:0] resolve0_off_i,
    input  logic        resolve0_rvc_i,
    input  logic [ 2:0] resolve0_kind_i,
    input  logic        resolve0_taken_i,
    input  logic [37:0] resolve0_target_i,
    input  logic        resolve1_valid_i,
    input  logic [ 5:0] resolve1_id_i,
    input  logic [ 3:0] resolve1_off_i,
    input  logic        resolve1_rvc_i,
    input  logic [ 2:0] resolve1_kind_i,
    input  logic        resolve1_taken_i,
    input  logic [37:0] resolve1_target_i,

    // Commit
    output logic       commit_ready_o,
    input  logic       commit0_valid_i,
    input  logic [5:0] commit0_id_i,
    input  logic [3:0] commit0_off_i,
    input  logic       commit0_rvc_i,
    input  logic       commit0_branch_i,
    input  logic       commit0_last_i,
    input  logic       commit1_valid_i,
    input  logic [5:0] commit1_id_i,
    input  logic [3:0] commit1_off_i,
    input  logic       commit1_rvc_i,
    input  logic       commit1_branch_i,
    input  logic       commit1_last_i,
    input  logic       commit2_valid_i,
    input  logic [5:0] commit2_id_i,
    input  logic [3:0] commit2_off_i,
    input  logic       commit2_rvc_i,
    input  logic       commit2_branch_i,
    input  logic       commit2_last_i,
    input  logic       commit3_valid_i,
    input  logic [5:0] commit3_id_i,
    input  logic [3:0] commit3_off_i,
    input  logic       commit3_rvc_i,
    input  logic       commit3_branch_i,
    input  logic       commit3_last_i,

    // Fetch
    output logic        fetch_req_valid_o,
    input  logic        fetch_req_ready_i,
    output logic [37:0] fetch_req_pc_o,
    output logic [ 5:0] fetch_req_id_o,
    output logic        fetch_kill_o,
    input  logic        fetch_rsp_valid_i,
    output logic        fetch_rsp_ready_o,
    input  logic [63:0] fetch_rsp_parcels0_i,
    input  logic [63:0] fetch_rsp_parcels1_i,
    input  logic [63:0] fetch_rsp_parcels2_i,
    input  logic [63:0] fetch_rsp_parcels3_i,
    input  logic        fetch_rsp_err_i,
    input  logic [ 3:0] fetch_rsp_err_parcel_i,
    output logic        prefetch_valid_o,
    input  logic        prefetch_ready_i,
    output logic [37:0] prefetch_pc_o,

    // Decode
    input  logic        dec_ready_i,
    output logic        dec0_valid_o,
    output logic [31:0] dec0_insn_o,
    output logic [37:0] dec0_pc_o,
    output logic [ 5:0] dec0_id_o,
    output logic [ 3:0] dec0_off_o,
    output logic        dec0_rvc_o,
    output logic        dec0_last_o,
    output logic        dec0_pred_taken_o,
    output logic [37:0] dec0_pred_target_o,
    output logic        dec0_fault_o,
    output logic        dec1_valid_o,
    output logic [31:0] dec1_insn_o,
    output logic [37:0] dec1_pc_o,
    output logic [ 5:0] dec1_id_o,
    output logic [ 3:0] dec1_off_o,
    output logic        dec1_rvc_o,
    output logic        dec1_last_o,
    output logic        dec1_pred_taken_o,
    output logic [37:0] dec1_pred_target_o,
    output logic        dec1_fault_o,
    output logic        dec2_valid_o,
    output logic [31:0] dec2_insn_o,
    output logic [37:0] dec2_pc_o,
    output logic [ 5:0] dec2_id_o,
    output logic [ 3:0] dec2_off_o,
    output logic        dec2_rvc_o,
    output logic        dec2_last_o,
    output logic        dec2_pred_taken_o,
    output logic [37:0] dec2_pred_target_o,
    output logic        dec2_fault_o,
    output logic        dec3_valid_o,
    output logic [31:0] dec3_insn_o,
    output logic [37:0] dec3_pc_o,
    output logic [ 5:0] dec3_id_o,
    output logic [ 3:0] dec3_off_o,
    output logic        dec3_rvc_o,
    output logic        dec3_last_o,
    output logic        dec3_pred_taken_o,
    output logic [37:0] dec3_pred_target_o,
    output logic        dec3_fault_o,

    // CSR port
    input  logic        csr_req_valid_i,
    output logic        csr_req_ready_o,
    input  logic        csr_req_write_i,
    input  logic [11:0] csr_req_addr_i,
    input  logic [63:0] csr_req_wdata_i,
    output logic        csr_rsp_valid_o,
    input  logic        csr_rsp_ready_i,
    output logic [63:0] csr_rsp_rdata_o,
    output logic        csr_rsp_err_o,

    // Verification trace
    output logic trace_s1_valid_o,
    output logic [5:0] trace_s1_id_o,
    output logic [37:0] trace_s1_pc_o,
    output logic trace_s1_ubtb_hit_o,
    output logic trace_s1_replay_o,
    output logic [37:0] trace_s1_next_o,
    output logic [1:0] trace_s1_hist_cnt_o,
    output logic [1:0] trace_s1_hist_bits_o,
    output logic [63:0] trace_s1_ghist0_o,
    output logic [63:0] trace_s1_ghist1_o,
    output logic [63:0] trace_s1_ghist2_o,
    output logic [63:0] trace_s1_ghist3_o,
    output logic [15:0] trace_s1_path_o,
    output logic trace_s2_way_hold_o,
    output logic trace_final_valid_o,
    output logic [5:0] trace_final_id_o,
    output logic [37:0] trace_final_pred_start_o,
    output logic [4:0] trace_final_pred_len_o,
    output logic trace_final_pred_slot0_valid_o,
    output logic [3:0] trace_final_pred_slot0_pos_o,
    output logic [2:0] trace_final_pred_slot0_kind_o,
    output logic trace_final_pred_slot0_rvc_o,
    output logic [37:0] trace_final_pred_slot0_target_o,
    output logic trace_final_pred_slot1_valid_o,
    output logic [3:0] trace_final_pred_slot1_pos_o,
    output logic [2:0] trace_final_pred_slot1_kind_o,
    output logic trace_final_pred_slot1_rvc_o,
    output logic [37:0] trace_final_pred_slot1_target_o,
    output logic [1:0] trace_final_pred_dir_o,
    output logic trace_final_pred_taken_o,
    output logic trace_final_pred_tslot_o,
    output logic [37:0] trace_final_pred_next_o,
    output logic [1:0] trace_final_pred_hist_cnt_o,
    output logic [1:0] trace_final_pred_hist_bits_o,
    output logic trace_final_pred_path_push_o,
    output logic [1:0] trace_final_pred_path_bits_o,
    output logic [1:0] trace_final_pred_ras_op_o,
    output logic [37:0] trace_final_pred_ras_push_o,
    output logic [4:0] trace_final_ras_ptr_o,
    output logic [37:0] trace_final_ras_top_o,
    output logic trace_flush_valid_o,
    output logic [1:0] trace_flush_src_o,
    output logic [5:0] trace_flush_id_o,
    output logic [4:0] trace_flush_cut_o,
    output logic trace_flush_whole_o,
    output logic [37:0] trace_flush_next_o,
    output logic trace_flush_next_from_ras_o,
    output logic [1:0] trace_flush_hist_cnt_o,
    output logic [1:0] trace_flush_hist_bits_o,
    output logic trace_flush_path_push_o,
    output logic [1:0] trace_flush_path_bits_o,
    output logic [1:0] trace_flush_ras_op_o,
    output logic [37:0] trace_flush_ras_push_o,
    output logic trace_flush_fencei_o,
    output logic trace_upd_commit_valid_o,
    output logic trace_upd_commit_drop_o,
    output logic trace_upd_commit_src_o,
    output logic [37:0] trace_upd_commit_start_o,
    output logic [3:0] trace_upd_commit_ctx_o,
    output logic trace_upd_commit_slot0_valid_o,
    output logic [3:0] trace_upd_commit_slot0_pos_o,
    output logic [2:0] trace_upd_commit_slot0_kind_o,
    output logic trace_upd_commit_slot0_rvc_o,
    output logic [37:0] trace_upd_commit_slot0_target_o,
    output logic trace_upd_commit_slot1_valid_o,
    output logic [3:0] trace_upd_commit_slot1_pos_o,
    output logic [2:0] trace_upd_commit_slot1_kind_o,
    output logic trace_upd_commit_slot1_rvc_o,
    output logic [37:0] trace_upd_commit_slot1_target_o,
    output logic [1:0] trace_upd_commit_cond_valid_o,
    output logic [1:0] trace_upd_commit_cond_taken_o,
    output logic trace_upd_commit_new_valid_o,
    output logic [3:0] trace_upd_commit_new_pos_o,
    output logic [2:0] trace_upd_commit_new_kind_o,
    output logic trace_upd_commit_new_rvc_o,
    output logic [37:0] trace_upd_commit_new_target_o,
    output logic trace_upd_commit_new_taken_o,
    output logic trace_upd_commit_ind_valid_o,
    output logic [3:0] trace_upd_commit_ind_pos_o,
    output logic [37:0] trace_upd_commit_ind_target_o,
    output logic [$bits(ol_meta_t)-1:0] trace_upd_commit_meta_o,
    output logic trace_upd_decode_valid_o,
    output logic trace_upd_decode_drop_o,
    output logic trace_upd_decode_src_o,
    output logic [37:0] trace_upd_decode_start_o,
    output logic [3:0] trace_upd_decode_ctx_o,
    output logic trace_upd_decode_slot0_valid_o,
    output logic [3:0] trace_upd_decode_slot0_pos_o,
    output logic [2:0] trace_upd_decode_slot0_kind_o,
    output logic trace_upd_decode_slot0_rvc_o,
    output logic [37:0] trace_upd_decode_slot0_target_o,
    output logic trace_upd_decode_slot1_valid_o,
    output logic [3:0] trace_upd_decode_slot1_pos_o,
    output logic [2:0] trace_upd_decode_slot1_kind_o,
    output logic trace_upd_decode_slot1_rvc_o,
    output logic [37:0] trace_upd_decode_slot1_target_o,
    output logic [1:0] trace_upd_decode_cond_valid_o,
    output logic [1:0] trace_upd_decode_cond_taken_o,
    output logic trace_upd_decode_new_valid_o,
    output logic [3:0] trace_upd_decode_new_pos_o,
    output logic [2:0] trace_upd_decode_new_kind_o,
    output logic trace_upd_decode_new_rvc_o,
    output logic [37:0] trace_upd_decode_new_target_o,
    output logic trace_upd_decode_new_taken_o,
    output logic trace_upd_decode_ind_valid_o,
    output logic [3:0] trace_upd_decode_ind_pos_o,
    output logic [37:0] trace_upd_decode_ind_target_o,
    output logic [$bits(ol_meta_t)-1:0] trace_upd_decode_meta_o,
    output logic trace_btb_wr_valid_o,
    output logic [8:0] trace_btb_wr_set_o,
    output logic [1:0] trace_btb_wr_way_o,
    output logic trace_btb_offer_valid_o,
    output logic [8:0] trace_btb_offer_set_o,
    output logic trace_btb_offer_region_o,
    output logic [11:0] trace_btb_wr_entry_tag_o,
    output logic [3:0] trace_btb_wr_entry_ctx_o,
    output logic [4:0] trace_btb_wr_entry_len_o,
    output logic trace_btb_wr_entry_slot0_valid_o,
    output logic [3:0] trace_btb_wr_entry_slot0_pos_o,
    output logic [2:0] trace_btb_wr_entry_slot0_kind_o,
    output logic trace_btb_wr_entry_slot0_rvc_o,
    output logic [19:0] trace_btb_wr_entry_slot0_offset_o,
    output logic trace_btb_wr_entry_slot0_far_target_o,
    output logic [3:0] trace_btb_wr_entry_slot0_region_o,
    output logic trace_btb_wr_entry_slot1_valid_o,
    output logic [3:0] trace_btb_wr_entry_slot1_pos_o,
    output logic [2:0] trace_btb_wr_entry_slot1_kind_o,
    output logic trace_btb_wr_entry_slot1_rvc_o,
    output logic [19:0] trace_btb_wr_entry_slot1_offset_o,
    output logic trace_btb_wr_entry_slot1_far_target_o,
    output logic [3:0] trace_btb_wr_entry_slot1_region_o,
    output logic trace_bim_wr_valid_o,
    output logic [7:0] trace_bim_wr_row_o,
    output logic [31:0] trace_bim_wr_pred_o,
    output logic [7:0] trace_bim_wr_hyst_o,
    output logic trace_retire_valid_o,
    output logic [5:0] trace_retire_id_o,
    output logic [$bits(ol_meta_t)-1:0] trace_final_meta_o,
    output logic [TageTables-1:0] trace_tage_wr_valid_o,
    output logic [TageTables-1:0] trace_tage_wr_aging_o,
    output logic [TageTables*TageIdxBits-1:0] trace_tage_wr_row_o,
    output logic [TageTables*$bits(tage_line_t)-1:0] trace_tage_wr_data_o,
    output logic trace_sc_wr_valid_o,
    output logic [7:0] trace_sc_wr_row_o,
    output logic [31:0] trace_sc_wr_data_o,
    output logic [5:0] trace_sc_thr_o,
    output logic [IttageTables-1:0] trace_itt_wr_valid_o,
    output logic [IttageTables*IttageIdxBits-1:0] trace_itt_wr_row_o,
    output logic [IttageTables*$bits(itt_entry_t)-1:0] trace_itt_wr_data_o,
    output logic [LoopEntries*LoopCountBits-1:0] trace_loop_spec_o,
    output logic trace_bim_silent_o,
    output logic [TageTables-1:0] trace_tage_silent_o,
    output logic trace_sc_silent_o,
    output logic [IttageTables-1:0] trace_itt_silent_o
);

  ol_redirect_t redir;
  logic [ResolvePorts-1:0] resolve_valid;
  ol_resolve_t [ResolvePorts-1:0] resolve;
  logic [CommitWidth-1:0] commit_valid;
  ol_commit_t [CommitWidth-1:0] commit;
  ol_fetch_req_t fetch_req;
  ol_fetch_rsp_t fetch_rsp;
  ol_prefetch_req_t prefetch;
  logic [DecodeWidth-1:0] dec_valid;
  ol_decode_t [DecodeWidth-1:0] dec;
  ol_csr_req_t csr_req;
  ol_csr_rsp_t csr_rsp;
  ol_trace_t trace;

  // Pack the redirect
  assign redir.id = redir_id_i;
  assign redir.off = redir_off_i;
  assign redir.rvc = redir_rvc_i;
  assign redir.kind = br_kind_t'(redir_kind_i);
  assign redir.taken = redir_taken_i;
  assign redir.cut_before = redir_cut_before_i;
  assign redir.target = redir_target_i;
  assign redir.cause = redirect_cause_t'(redir_cause_i);
  assign redir.ctx.priv = redir_priv_i;
  assign redir.ctx.asid = redir_asid_i;

  // Pack the resolutions
  assign resolve_valid[0] = resolve0_valid_i;
  assign resolve[0].id = resolve0_id_i;
  assign resolve[0].off = resolve0_off_i;
  assign resolve[0].rvc = resolve0_rvc_i;
  assign resolve[0].kind = br_kind_t'(resolve0_kind_i);
  assign resolve[0].taken = resolve0_taken_i;
  assign resolve[0].target = resolve0_target_i;
  assign resolve_valid[1] = resolve1_valid_i;
  assign resolve[1].id = resolve1_id_i;
  assign resolve[1].off = resolve1_off_i;
  assign resolve[1].rvc = resolve1_rvc_i;
  assign resolve[1].kind = br_kind_t'(resolve1_kind_i);
  assign resolve[1].taken = resolve1_taken_i;
  assign resolve[1].target = resolve1_target_i;

  // Pack the commit lanes
  assign commit_valid[0] = commit0_valid_i;
  assign commit[0].id = commit0_id_i;
  assign commit[0].off = commit0_off_i;
  assign commit[0].rvc = commit0_rvc_i;
  assign commit[0].branch = commit0_branch_i;
  assign commit[0].last = commit0_last_i;
  assign commit_valid[1] = commit1_valid_i;
  assign commit[1].id = commit1_id_i;
  assign commit[1].off = commit1_off_i;
  assign commit[1].rvc = commit1_rvc_i;
  assign commit[1].branch = commit1_branch_i;
  assign commit[1].last = commit1_last_i;
  assign commit_valid[2] = commit2_valid_i;
  assign commit[2].id = commit2_id_i;
  assign commit[2].off = commit2_off_i;
  assign commit[2].rvc = commit2_rvc_i;
  assign commit[2].branch = commit2_branch_i;
  assign commit[2].last = commit2_last_i;
  assign commit_valid[3] = commit3_valid_i;
  assign commit[3].id = commit3_id_i;
  assign commit[3].off = commit3_off_i;
  assign commit[3].rvc = commit3_rvc_i;
  assign commit[3].branch = commit3_branch_i;
  assign commit[3].last = commit3_last_i;

  // Pack the fetch response
  assign fetch_rsp.parcels = {
    fetch_rsp_parcels3_i, fetch_rsp_parcels2_i, fetch_rsp_parcels1_i, fetch_rsp_parcels0_i
  };
  assign fetch_rsp.err = fetch_rsp_err_i;
  assign fetch_rsp.err_parcel = fetch_rsp_err_parcel_i;

  // Pack the CSR request
  assign csr_req.write = csr_req_write_i;
  assign csr_req.addr = csr_req_addr_i;
  assign csr_req.wdata = csr_req_wdata_i;

  ol_bpu u_bpu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reset_pc_i       (reset_pc_i),
      .redir_valid_i    (redir_valid_i),
      .redir_ready_o    (redir_ready_o),
      .redir_i          (redir),
      .resolve_valid_i  (resolve_valid),
      .resolve_ready_o  (resolve_ready_o),
      .resolve_i        (resolve),
      .commit_valid_i   (commit_valid),
      .commit_ready_o   (commit_ready_o),
      .commit_i         (commit),
      .fetch_req_valid_o(fetch_req_valid_o),
      .fetch_req_ready_i(fetch_req_ready_i),
      .fetch_req_o      (fetch_req),
      .fetch_kill_o     (fetch_kill_o),
      .fetch_rsp_valid_i(fetch_rsp_valid_i),
      .fetch_rsp_ready_o(fetch_rsp_ready_o),
      .fetch_rsp_i      (fetch_rsp),
      .prefetch_valid_o (prefetch_valid_o),
      .prefetch_ready_i (prefetch_ready_i),
      .prefetch_o       (prefetch),
      .dec_valid_o      (dec_valid),
      .dec_ready_i      (dec_ready_i),
      .dec_o            (dec),
      .csr_req_valid_i  (csr_req_valid_i),
      .csr_req_ready_o  (csr_req_ready_o),
      .csr_req_i        (csr_req),
      .csr_rsp_valid_o  (csr_rsp_valid_o),
      .csr_rsp_ready_i  (csr_rsp_ready_i),
      .csr_rsp_o        (csr_rsp),
      .trace_o          (trace)
  );

  // Unpack the fetch request and prefetch hint
  assign fetch_req_pc_o = fetch_req.pc;
  assign fetch_req_id_o = fetch_req.id;
  assign prefetch_pc_o = prefetch.pc;

  // Unpack the decode lanes
  assign dec0_valid_o = dec_valid[0];
  assign dec0_insn_o = dec[0].insn;
  assign dec0_pc_o = dec[0].pc;
  assign dec0_id_o = dec[0].id;
  assign dec0_off_o = dec[0].off;
  assign dec0_rvc_o = dec[0].rvc;
  assign dec0_last_o = dec[0].last;
  assign dec0_pred_taken_o = dec[0].pred_taken;
  assign dec0_pred_target_o = dec[0].pred_target;
  assign dec0_fault_o = dec[0].fault;
  assign dec1_valid_o = dec_valid[1];
  assign dec1_insn_o = dec[1].insn;
  assign dec1_pc_o = dec[1].pc;
  assign dec1_id_o = dec[1].id;
  assign dec1_off_o = dec[1].off;
  assign dec1_rvc_o = dec[1].rvc;
  assign dec1_last_o = dec[1].last;
  assign dec1_pred_taken_o = dec[1].pred_taken;
  assign dec1_pred_target_o = dec[1].pred_target;
  assign dec1_fault_o = dec[1].fault;
  assign dec2_valid_o = dec_valid[2];
  assign dec2_insn_o = dec[2].insn;
  assign dec2_pc_o = dec[2].pc;
  assign dec2_id_o = dec[2].id;
  assign dec2_off_o = dec[2].off;
  assign dec2_rvc_o = dec[2].rvc;
  assign dec2_last_o = dec[2].last;
  assign dec2_pred_taken_o = dec[2].pred_taken;
  assign dec2_pred_target_o = dec[2].pred_target;
  assign dec2_fault_o = dec[2].fault;
  assign dec3_valid_o = dec_valid[3];
  assign dec3_insn_o = dec[3].insn;
  assign dec3_pc_o = dec[3].pc;
  assign dec3_id_o = dec[3].id;
  assign dec3_off_o = dec[3].off;
  assign dec3_rvc_o = dec[3].rvc;
  assign dec3_last_o = dec[3].last;
  assign dec3_pred_taken_o = dec[3].pred_taken;
  assign dec3_pred_target_o = dec[3].pred_target;
  assign dec3_fault_o = dec[3].fault;

  // Unpack the CSR response
  assign csr_rsp_rdata_o = csr_rsp.rdata;
  assign csr_rsp_err_o = csr_rsp.err;

  // Unpack the verification trace
  assign trace_s1_valid_o = trace.s1_valid;
  assign trace_s1_id_o = trace.s1_id;
  assign trace_s1_pc_o = trace.s1_pc;
  assign trace_s1_ubtb_hit_o = trace.s1_ubtb_hit;
  assign trace_s1_replay_o = trace.s1_replay;
  assign trace_s1_next_o = trace.s1_next;
  assign trace_s1_hist_cnt_o = trace.s1_hist_cnt;
  assign trace_s1_hist_bits_o = trace.s1_hist_bits;
  assign trace_s1_ghist0_o = trace.s1_ghist[63:0];
  assign trace_s1_ghist1_o = trace.s1_ghist[127:64];
  assign trace_s1_ghist2_o = trace.s1_ghist[191:128];
  assign trace_s1_ghist3_o = trace.s1_ghist[255:192];
  assign trace_s1_path_o = trace.s1_path;
  assign trace_s2_way_hold_o = trace.s2_way_hold;
  assign trace_final_valid_o = trace.final_valid;
  assign trace_final_id_o = trace.final_id;
  assign trace_final_pred_start_o = trace.final_pred.start;
  assign trace_final_pred_len_o = trace.final_pred.len;
  assign trace_final_pred_slot0_valid_o = trace.final_pred.slot[0].valid;
  assign trace_final_pred_slot0_pos_o = trace.final_pred.slot[0].pos;
  assign trace_final_pred_slot0_kind_o = trace.final_pred.slot[0].kind;
  assign trace_final_pred_slot0_rvc_o = trace.final_pred.slot[0].rvc;
  assign trace_final_pred_slot0_target_o = trace.final_pred.slot[0].target;
  assign trace_final_pred_slot1_valid_o = trace.final_pred.slot[1].valid;
  assign trace_final_pred_slot1_pos_o = trace.final_pred.slot[1].pos;
  assign trace_final_pred_slot1_kind_o = trace.final_pred.slot[1].kind;
  assign trace_final_pred_slot1_rvc_o = trace.final_pred.slot[1].rvc;
  assign trace_final_pred_slot1_target_o = trace.final_pred.slot[1].target;
  assign trace_final_pred_dir_o = trace.final_pred.dir;
  assign trace_final_pred_taken_o = trace.final_pred.taken;
  assign trace_final_pred_tslot_o = trace.final_pred.tslot;
  assign trace_final_pred_next_o = trace.final_pred.next;
  assign trace_final_pred_hist_cnt_o = trace.final_pred.hist_cnt;
  assign trace_final_pred_hist_bits_o = trace.final_pred.hist_bits;
  assign trace_final_pred_path_push_o = trace.final_pred.path_push;
  assign trace_final_pred_path_bits_o = trace.final_pred.path_bits;
  assign trace_final_pred_ras_op_o = trace.final_pred.ras_op;
  assign trace_final_pred_ras_push_o = trace.final_pred.ras_push;
  assign trace_final_ras_ptr_o = trace.final_ras_ptr;
  assign trace_final_ras_top_o = trace.final_ras_top;
  assign trace_flush_valid_o = trace.flush.valid;
  assign trace_flush_src_o = trace.flush.src;
  assign trace_flush_id_o = trace.flush.id;
  assign trace_flush_cut_o = trace.flush.cut;
  assign trace_flush_whole_o = trace.flush.whole;
  assign trace_flush_next_o = trace.flush.next;
  assign trace_flush_next_from_ras_o = trace.flush.next_from_ras;
  assign trace_flush_hist_cnt_o = trace.flush.hist_cnt;
  assign trace_flush_hist_bits_o = trace.flush.hist_bits;
  assign trace_flush_path_push_o = trace.flush.path_push;
  assign trace_flush_path_bits_o = trace.flush.path_bits;
  assign trace_flush_ras_op_o = trace.flush.ras_op;
  assign trace_flush_ras_push_o = trace.flush.ras_push;
  assign trace_flush_fencei_o = trace.flush.fencei;
  assign trace_upd_commit_valid_o = trace.upd_commit_valid;
  assign trace_upd_commit_drop_o = trace.upd_commit_drop;
  assign trace_upd_commit_src_o = trace.upd_commit.src;
  assign trace_upd_commit_start_o = trace.upd_commit.start;
  assign trace_upd_commit_ctx_o = trace.upd_commit.ctx;
  assign trace_upd_commit_slot0_valid_o = trace.upd_commit.slot[0].valid;
  assign trace_upd_commit_slot0_pos_o = trace.upd_commit.slot[0].pos;
  assign trace_upd_commit_slot0_kind_o = trace.upd_commit.slot[0].kind;
  assign trace_upd_commit_slot0_rvc_o = trace.upd_commit.slot[0].rvc;
  assign trace_upd_commit_slot0_target_o = trace.upd_commit.slot[0].target;
  assign trace_upd_commit_slot1_valid_o = trace.upd_commit.slot[1].valid;
  assign trace_upd_commit_slot1_pos_o = trace.upd_commit.slot[1].pos;
  assign trace_upd_commit_slot1_kind_o = trace.upd_commit.slot[1].kind;
  assign trace_upd_commit_slot1_rvc_o = trace.upd_commit.slot[1].rvc;
  assign trace_upd_commit_slot1_target_o = trace.upd_commit.slot[1].target;
  assign trace_upd_commit_cond_valid_o = trace.upd_commit.cond_valid;
  assign trace_upd_commit_cond_taken_o = trace.upd_commit.cond_taken;
  assign trace_upd_commit_new_valid_o = trace.upd_commit.new_valid;
  assign trace_upd_commit_new_pos_o = trace.upd_commit.new_pos;
  assign trace_upd_commit_new_kind_o = trace.upd_commit.new_kind;
  assign trace_upd_commit_new_rvc_o = trace.upd_commit.new_rvc;
  assign trace_upd_commit_new_target_o = trace.upd_commit.new_target;
  assign trace_upd_commit_new_taken_o = trace.upd_commit.new_taken;
  assign trace_upd_commit_ind_valid_o = trace.upd_commit.ind_valid;
  assign trace_upd_commit_ind_pos_o = trace.upd_commit.ind_pos;
  assign trace_upd_commit_ind_target_o = trace.upd_commit.ind_target;
  assign trace_upd_commit_meta_o = trace.upd_commit.meta;
  assign trace_upd_decode_valid_o = trace.upd_decode_valid;
  assign trace_upd_decode_drop_o = trace.upd_decode_drop;
  assign trace_upd_decode_src_o = trace.upd_decode.src;
  assign trace_upd_decode_start_o = trace.upd_decode.start;
  assign trace_upd_decode_ctx_o = trace.upd_decode.ctx;
  assign trace_upd_decode_slot0_valid_o = trace.upd_decode.slot[0].valid;
  assign trace_upd_decode_slot0_pos_o = trace.upd_decode.slot[0].pos;
  assign trace_upd_decode_slot0_kind_o = trace.upd_decode.slot[0].kind;
  assign trace_upd_decode_slot0_rvc_o = trace.upd_decode.slot[0].rvc;
  assign trace_upd_decode_slot0_target_o = trace.upd_decode.slot[0].target;
  assign trace_upd_decode_slot1_valid_o = trace.upd_decode.slot[1].valid;
  assign trace_upd_decode_slot1_pos_o = trace.upd_decode.slot[1].pos;
  assign trace_upd_decode_slot1_kind_o = trace.upd_decode.slot[1].kind;
  assign trace_upd_decode_slot1_rvc_o = trace.upd_decode.slot[1].rvc;
  assign trace_upd_decode_slot1_target_o = trace.upd_decode.slot[1].target;
  assign trace_upd_decode_cond_valid_o = trace.upd_decode.cond_valid;
  assign trace_upd_decode_cond_taken_o = trace.upd_decode.cond_taken;
  assign trace_upd_decode_new_valid_o = trace.upd_decode.new_valid;
  assign trace_upd_decode_new_pos_o = trace.upd_decode.new_pos;
  assign trace_upd_decode_new_kind_o = trace.upd_decode.new_kind;
  assign trace_upd_decode_new_rvc_o = trace.upd_decode.new_rvc;
  assign trace_upd_decode_new_target_o = trace.upd_decode.new_target;
  assign trace_upd_decode_new_taken_o = trace.upd_decode.new_taken;
  assign trace_upd_decode_ind_valid_o = trace.upd_decode.ind_valid;
  assign trace_upd_decode_ind_pos_o = trace.upd_decode.ind_pos;
  assign trace_upd_decode_ind_target_o = trace.upd_decode.ind_target;
  assign trace_upd_decode_meta_o = trace.upd_decode.meta;
  assign trace_btb_wr_valid_o = trace.btb_wr_valid;
  assign trace_btb_wr_set_o = trace.btb_wr_set;
  assign trace_btb_wr_way_o = trace.btb_wr_way;
  assign trace_btb_offer_valid_o = trace.btb_offer_valid;
  assign trace_btb_offer_set_o = trace.btb_offer_set;
  assign trace_btb_offer_region_o = trace.btb_offer_region;
  assign trace_btb_wr_entry_tag_o = trace.btb_wr_entry.tag;
  assign trace_btb_wr_entry_ctx_o = trace.btb_wr_entry.ctx;
  assign trace_btb_wr_entry_len_o = trace.btb_wr_entry.len;
  assign trace_btb_wr_entry_slot0_valid_o = trace.btb_wr_entry.slot[0].valid;
  assign trace_btb_wr_entry_slot0_pos_o = trace.btb_wr_entry.slot[0].pos;
  assign trace_btb_wr_entry_slot0_kind_o = trace.btb_wr_entry.slot[0].kind;
  assign trace_btb_wr_entry_slot0_rvc_o = trace.btb_wr_entry.slot[0].rvc;
  assign trace_btb_wr_entry_slot0_offset_o = trace.btb_wr_entry.slot[0].offset;
  assign trace_btb_wr_entry_slot0_far_target_o = trace.btb_wr_entry.slot[0].far_target;
  assign trace_btb_wr_entry_slot0_region_o = trace.btb_wr_entry.slot[0].region;
  assign trace_btb_wr_entry_slot1_valid_o = trace.btb_wr_entry.slot[1].valid;
  assign trace_btb_wr_entry_slot1_pos_o = trace.btb_wr_entry.slot[1].pos;
  assign trace_btb_wr_entry_slot1_kind_o = trace.btb_wr_entry.slot[1].kind;
  assign trace_btb_wr_entry_slot1_rvc_o = trace.btb_wr_entry.slot[1].rvc;
  assign trace_btb_wr_entry_slot1_offset_o = trace.btb_wr_entry.slot[1].offset;
  assign trace_btb_wr_entry_slot1_far_target_o = trace.btb_wr_entry.slot[1].far_target;
  assign trace_btb_wr_entry_slot1_region_o = trace.btb_wr_entry.slot[1].region;
  assign trace_bim_wr_valid_o = trace.bim_wr_valid;
  assign trace_bim_wr_row_o = trace.bim_wr_row;
  assign trace_bim_wr_pred_o = trace.bim_wr_pred;
  assign trace_bim_wr_hyst_o = trace.bim_wr_hyst;
  assign trace_retire_valid_o = trace.retire_valid;
  assign trace_retire_id_o = trace.retire_id;

  // Pass the predictor fields as packed vectors, which the C++ side splits by field
  assign trace_final_meta_o = trace.final_meta;
  assign trace_tage_wr_valid_o = trace.tage_wr_valid;
  assign trace_tage_wr_aging_o = trace.tage_wr_aging;
  assign trace_tage_wr_row_o = trace.tage_wr_row;
  assign trace_tage_wr_data_o = trace.tage_wr_data;
  assign trace_sc_wr_valid_o = trace.sc_wr_valid;
  assign trace_sc_wr_row_o = trace.sc_wr_row;
  assign trace_sc_wr_data_o = trace.sc_wr_data;
  assign trace_sc_thr_o = trace.sc_thr;
  assign trace_itt_wr_valid_o = trace.itt_wr_valid;
  assign trace_itt_wr_row_o = trace.itt_wr_row;
  assign trace_itt_wr_data_o = trace.itt_wr_data;
  assign trace_loop_spec_o = trace.loop_spec;
  assign trace_bim_silent_o = trace.bim_silent;
  assign trace_tage_silent_o = trace.tage_silent;
  assign trace_sc_silent_o = trace.sc_silent;
  assign trace_itt_silent_o = trace.itt_silent;

endmodule
