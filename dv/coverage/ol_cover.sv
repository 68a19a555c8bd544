// Cover points of the verification plan

// Redirects, commit and the straddling, call and return-stack cases
module ol_cover_ftq
  import ol_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         backend_take_i,
    input ftq_id_t                      redir_id_i,
    input ftq_id_t                      head_i,
    input logic                         resolve_dropped_i,
    input logic       [CommitWidth-1:0] commit_fire_i,
    input ol_commit_t [CommitWidth-1:0] commit_i,
    input ol_flush_t                    flush_i,
    input logic                         final_valid_i,
    input ftq_id_t                      final_id_i,
    input ol_pred_t                     final_pred_i,
    input logic                         retire_valid_i,
    input ftq_id_t                      retire_id_i,
    input logic                         retire_taken_i,
    input br_kind_t                     retire_kind_i
);

  localparam int unsigned DepthBits = 7;

  // Remember the last back-end redirect until its block retires
  logic last_valid_q;
  ftq_id_t last_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_id_q <= '0;
    end else if (backend_take_i) begin
      last_valid_q <= 1'b1;
      last_id_q <= redir_id_i;
    end else if (retire_valid_i && retire_id_i == last_id_q) begin
      last_valid_q <= 1'b0;
    end
  end

  logic older_redirect;
  assign older_redirect = backend_take_i && last_valid_q &&
      ftq_id_t'(redir_id_i - head_i) < ftq_id_t'(last_id_q - head_i);

  // Match a commit lane against the redirected block
  logic commit_redirected;
  always_comb begin
    commit_redirected = 1'b0;
    for (int l = 0; l < CommitWidth; l++) begin
      if (commit_fire_i[l] && commit_i[l].id == redir_id_i) begin
        commit_redirected = 1'b1;
      end
    end
  end

  // Describe the taken slot of a final prediction
  slot_info_t final_slot;
  pc_t final_branch_pc;
  logic final_call;
  logic final_ret;
  logic final_straddle;

  assign final_slot = final_pred_i.slot[final_pred_i.tslot];
  assign final_branch_pc = final_pred_i.start + pc_t'(final_slot.pos);
  assign final_call = final_pred_i.taken && is_call(final_slot.kind);
  assign final_ret = final_pred_i.taken && is_ret(final_slot.kind);
  assign final_straddle = final_pred_i.taken && !final_slot.rvc &&
      final_slot.pos == parcel_t'(BlockParcels - 1);

  // Keep the last final block
  logic prev_valid_q;
  ftq_id_t prev_id_q;
  logic prev_call_q;
  logic prev_split_q;
  logic [VaddrBits-1:5] prev_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_id_q <= '0;
      prev_call_q <= 1'b0;
      prev_split_q <= 1'b0;
      prev_window_q <= '0;
    end else if (final_valid_i) begin
      prev_valid_q <= 1'b1;
      prev_id_q <= final_id_i;
      prev_call_q <= final_call;
      prev_split_q <= !final_pred_i.taken && final_pred_i.len == blk_len_t'(BlockParcels - 1);
      prev_window_q <= final_branch_pc[VaddrBits-1:5];
    end
  end

  logic follows_prev;
  logic call_return_window;
  logic straddled_taken;
  assign follows_prev = final_valid_i && prev_valid_q && final_id_i == prev_id_q + ftq_id_t'(1);
  assign call_return_window = follows_prev && final_ret && prev_call_q &&
      final_branch_pc[VaddrBits-1:5] == prev_window_q;

  // A 32-bit branch at position 15 ends its block at 15 and is predicted in the next block
  assign straddled_taken = follows_prev && prev_split_q && final_pred_i.taken && !final_slot.rvc &&
      final_slot.pos == '0;

  // Count the call depth of the retired path
  logic retire_call;
  logic retire_ret;
  logic retire_push;
  logic retire_pop;
  logic [DepthBits-1:0] depth_q;

  assign retire_call = retire_valid_i && retire_taken_i && is_call(retire_kind_i);
  assign retire_ret  = retire_valid_i && retire_taken_i && is_ret(retire_kind_i);
  assign retire_push = retire_call && !retire_ret;
  assign retire_pop  = retire_ret && !retire_call;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else if (retire_push && depth_q != '1) begin
      depth_q <= depth_q + DepthBits'(1);
    end else if (retire_pop && depth_q != '0) begin
      depth_q <= depth_q - DepthBits'(1);
    end
  end

  OlderRedirect_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) older_redirect);
  ResolutionDropped_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resolve_dropped_i);
  RedirectAndCommit_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) backend_take_i && commit_redirected);
  WholeBlockFlush_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid && flush_i.whole);
  StraddlingBranch_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) final_valid_i && final_straddle);
  StraddledBranchTaken_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) straddled_taken);
  CallReturnWindow_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) call_return_window);
  RasWrap_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      retire_push && depth_q == DepthBits'(RasEntries));

endmodule

// Main prediction overrides
module ol_cover_pred (
    input logic clk_i,
    input logic rst_ni,
    input logic override_i,
    input logic next_differs_i,
    input logic hist_differs_i,
    input logic path_differs_i
);

  OverrideNext_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) override_i && next_differs_i);
  OverrideHistory_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) override_i && hist_differs_i);
  OverridePath_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) override_i && path_differs_i);

endmodule

// Decode redirects by predecode rule
module ol_cover_predec (
    input logic clk_i,
    input logic rst_ni,
    input logic rule_jal_i,
    input logic rule_ret_i,
    input logic rule_mismatch_i,
    input logic rule_incomplete_i,
    input logic rule_empty_i
);

  DecodeRule1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rule_jal_i);
  DecodeRule2_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rule_ret_i);
  DecodeRule3_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rule_mismatch_i);
  DecodeRule4_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rule_incomplete_i);
  DecodeRule5_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rule_empty_i);

endmodule

// Micro-BTB writes
module ol_cover_ubtb (
    input logic clk_i,
    input logic rst_ni,
    input logic fill_i,
    input logic rewrite_i,
    input logic s3_inval_i,
    input logic coherence_inval_i
);

  UbtbFill_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_i);
  UbtbRewrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rewrite_i);
  UbtbS3Inval_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_inval_i);
  UbtbCoherenceInval_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) coherence_inval_i);

endmodule

// BTB allocation
module ol_cover_btb (
    input logic clk_i,
    input logic rst_ni,
    input logic alloc_free_i,
    input logic alloc_victim_i
);

  BtbAllocInvalid_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_free_i);
  BtbAllocVictim_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_victim_i);

endmodule

// BTB merge and far targets
module ol_cover_btb_merge
  import ol_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       write_i,
    input logic       alloc_i,
    input logic       kept_i,
    input logic       far_i,
    input parcel_t    new_pos_i,
    input logic       new_rvc_i,
    input btb_entry_t base_i,
    input logic       region_hit_i
);

  // Classify the merge against the entry read for it
  logic straddle;
  logic [1:0] same_pos;
  logic replaced;
  logic both_valid;
  logic merge;

  assign straddle = !new_rvc_i && new_pos_i == parcel_t'(BlockParcels - 1);
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      same_pos[s] = base_i.slot[s].valid && base_i.slot[s].pos == new_pos_i;
    end
  end
  assign replaced = same_pos != 2'b00;
  assign both_valid = base_i.slot[0].valid && base_i.slot[1].valid;
  assign merge = write_i && !alloc_i && !straddle;

  BtbMergeReplace_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) merge && replaced);
  BtbMergeAdd_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) merge && !replaced && !both_valid && kept_i);
  BtbMergeThird_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) merge && !replaced && both_valid);
  BtbMergeStraddle_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && straddle);
  BtbMergePastLength_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      merge && blk_len_t'(new_pos_i) >= base_i.len);
  RegionMatch_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && far_i && region_hit_i);
  RegionAlloc_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_i && far_i && !region_hit_i);

endmodule

// Dropped updates
module ol_cover_update (
    input logic clk_i,
    input logic rst_ni,
    input logic drop_i
);

  UpdateDropped_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);

endmodule

// Flush commands and context reclaim
module ol_cover_ctl
  import ol_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            flush_start_i,
    input ol_struct_mask_t flush_mask_i,
    input logic            traffic_i,
    input logic            reclaim_i
);

  logic flush;
  assign flush = flush_start_i && traffic_i;

  FlushUbtb_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.ubtb);
  FlushBtb_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.btb);
  FlushTage_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.tage);
  FlushSc_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.sc);
  FlushLoop_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.loop);
  FlushIttage_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.ittage);
  FlushRas_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.ras);
  FlushLpbuf_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush && flush_mask_i.lpbuf);
  ContextReclaim_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reclaim_i);

endmodule

// Context switch at the top level, and the coverage data of a harness run
module ol_cover_bpu (
    input logic clk_i,
    input logic rst_ni,
    input logic redir_fire_i,
    input logic ctx_change_i,
    input logic older_in_flight_i
);

  import "DPI-C" function void ol_cover_write();

  ContextSwitchInFlight_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      redir_fire_i && ctx_change_i && older_in_flight_i);

  // Write the counts when the harness ends the run
  final ol_cover_write();

endmodule

bind ol_ftq ol_cover_ftq u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .backend_take_i   (backend_take),
    .redir_id_i       (redir_i.id),
    .head_i           (head_q),
    .resolve_dropped_i(backend_take && (resolve_valid_i & ~resolve_fire) != '0),
    .commit_fire_i    (u_commit.commit_fire),
    .commit_i         (commit_i),
    .flush_i          (flush_o),
    .final_valid_i    (final_valid_i),
    .final_id_i       (final_id_i),
    .final_pred_i     (final_pred_i),
    .retire_valid_i   (retire_valid_o),
    .retire_id_i      (retire_id_o),
    .retire_taken_i   (pred_q[head_idx].taken),
    .retire_kind_i    (slot_q[head_idx][pred_q[head_idx].tslot].kind)
);

bind ol_pred ol_cover_pred u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .override_i(flush_i.valid && flush_i.src == SRC_S3),
    .next_differs_i(s3_pred.next != s3_q.s1.next),
    .hist_differs_i(s3_pred.hist_cnt != s3_q.s1.hist_cnt || s3_pred.hist_bits != s3_q.s1.hist_bits),
    .path_differs_i(s3_pred.path_push != s3_q.s1.path_push || s3_pred.path_bits != s3_q.s1.path_bits)
);

// Count a decode redirect when the FTQ takes it. c_ack is not used, because it stays clear when
// the redirect removes its own block whole, as rule 5 does.
bind ol_predec ol_cover_predec u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rule_jal_i       (flush_decode && dec_redir_valid_o && c_q[0].rule == RULE_JAL),
    .rule_ret_i       (flush_decode && dec_redir_valid_o && c_q[0].rule == RULE_RET),
    .rule_mismatch_i  (flush_decode && dec_redir_valid_o && c_q[0].rule == RULE_MISMATCH),
    .rule_incomplete_i(flush_decode && dec_redir_valid_o && c_q[0].rule == RULE_INCOMPLETE),
    .rule_empty_i     (flush_decode && dec_redir_valid_o && c_q[0].rule == RULE_EMPTY)
);

bind ol_ubtb ol_cover_ubtb u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fill_i(s3_write && !s3_present),
    .rewrite_i(s3_write && s3_present),
    .s3_inval_i(s3_drop),
    .coherence_inval_i(inval_valid_i && (inval_match & (valid_q | (s3_write ? write_sel : '0))) != '0)
);

bind ol_btb ol_cover_btb u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_free_i  (train_write && upd_req_i.alloc && free_found),
    .alloc_victim_i(train_write && upd_req_i.alloc && !free_found)
);

bind ol_update_btb ol_cover_btb_merge u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (req_valid && req_write && rsp_i.gnt),
    .alloc_i     (merged.alloc),
    .kept_i      (merged.new_kept),
    .far_i       (merged.new_far),
    .new_pos_i   (head_work.new_pos),
    .new_rvc_i   (head_work.new_rvc),
    .base_i      (head_data.entry[merged.way]),
    .region_hit_i(region_hit_i)
);

bind ol_update ol_cover_update u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .drop_i(commit_drop_o || decode_drop_o)
);

bind ol_ctl ol_cover_ctl u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_start_i(flush_start),
    .flush_mask_i (flush_mask),
    .traffic_i    (ftq_ctx_in_use_i != '0 || !pred_idle_i),
    .reclaim_i    (reclaim_start)
);

bind ol_bpu ol_cover_bpu u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .redir_fire_i     (redir_valid_i && redir_ready_o),
    .ctx_change_i     (u_ctl.redir_key != u_ctl.map_key_q[u_ctl.ctx_q]),
    .older_in_flight_i(ftq_head != redir_i.id)
);
