// FTQ proof harness

module ol_ftq_formal
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    ready_i,
    input ctx_id_t ctx_i,

    input logic           alloc_valid_i,
    input ol_pred_t       alloc_pred_i,
    input logic           s3_valid_i,
    input ftq_id_t        s3_id_i,
    input ol_pred_t       s3_pred_i,
    input logic           final_valid_i,
    input ftq_id_t        final_id_i,
    input ol_pred_t       final_pred_i,
    input ol_meta_t       final_meta_i,
    input ol_lpbuf_mark_t alloc_mark_i,
    input ol_lpbuf_mark_t s3_mark_i,

    input ol_flush_t    ovr_s3_i,
    input ol_flush_t    ovr_s4_i,
    input logic         dec_redir_valid_i,
    input ol_redirect_t dec_redir_i,
    input logic         dec_redir_ras_i,
    input logic         redir_valid_i,
    input ol_redirect_t redir_i,
    input pc_t          ras_restore_pc_i,

    input logic        [ResolvePorts-1:0] resolve_valid_i,
    input ol_resolve_t [ResolvePorts-1:0] resolve_i,
    input logic        [ CommitWidth-1:0] commit_valid_i,
    input ol_commit_t  [ CommitWidth-1:0] commit_i,

    input logic    fetch_req_ready_i,
    input logic    fetch_rsp_fire_i,
    input logic    prefetch_ready_i,
    input ftq_id_t view_id_i,
    input ftq_id_t view_next_id_i
);

  localparam int unsigned Entries = FtqEntries;

  logic alloc_ready;
  ftq_id_t alloc_id;
  ol_flush_t flush;
  logic fetch_req_valid;
  ol_fetch_req_t fetch_req;
  logic fetch_kill;
  ftq_id_t rsp_id;
  logic prefetch_valid;
  ol_prefetch_req_t prefetch;
  logic view_final;
  ol_pred_t view_pred;
  ol_lpbuf_mark_t view_mark;
  ctx_id_t view_ctx;
  logic view_next_valid;
  pc_t view_next_start;
  ftq_id_t head;
  logic upd_valid;
  logic upd_replay;
  ol_update_t upd;
  logic retire_valid;
  ftq_id_t retire_id;
  logic [CtxIds-1:0] ctx_in_use;
  logic [8:0] events;
  logic [2:0] commit_insns;

  ol_ftq dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (ready_i),
      .ctx_i             (ctx_i),
      .alloc_ready_o     (alloc_ready),
      .alloc_id_o        (alloc_id),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_pred_i      (alloc_pred_i),
      .s3_valid_i        (s3_valid_i),
      .s3_id_i           (s3_id_i),
      .s3_pred_i         (s3_pred_i),
      .final_valid_i     (final_valid_i),
      .final_id_i        (final_id_i),
      .final_pred_i      (final_pred_i),
      .final_meta_i      (final_meta_i),
      .alloc_mark_i      (alloc_mark_i),
      .s3_mark_i         (s3_mark_i),
      .ovr_s3_i          (ovr_s3_i),
      .ovr_s4_i          (ovr_s4_i),
      .dec_redir_valid_i (dec_redir_valid_i),
      .dec_redir_i       (dec_redir_i),
      .dec_redir_ras_i   (dec_redir_ras_i),
      .redir_valid_i     (redir_valid_i),
      .redir_i           (redir_i),
      .ras_restore_pc_i  (ras_restore_pc_i),
      .redir_flush_o     (),
      .flush_o           (flush),
      .resolve_valid_i   (resolve_valid_i),
      .resolve_i         (resolve_i),
      .commit_valid_i    (commit_valid_i),
      .commit_i          (commit_i),
      .fetch_req_valid_o (fetch_req_valid),
      .fetch_req_ready_i (fetch_req_ready_i),
      .fetch_req_o       (fetch_req),
      .fetch_kill_o      (fetch_kill),
      .fetch_rsp_fire_i  (fetch_rsp_fire_i),
      .rsp_id_o          (rsp_id),
      .prefetch_valid_o  (prefetch_valid),
      .prefetch_ready_i  (prefetch_ready_i),
      .prefetch_o        (prefetch),
      .view_id_i         (view_id_i),
      .view_next_id_i    (view_next_id_i),
      .view_final_o      (view_final),
      .view_pred_o       (view_pred),
      .view_mark_o       (view_mark),
      .view_ctx_o        (view_ctx),
      .view_next_valid_o (view_next_valid),
      .view_next_start_o (view_next_start),
      .head_o            (head),
      .upd_valid_o       (upd_valid),
      .upd_replay_o      (upd_replay),
      .upd_o             (upd),
      .retire_valid_o    (retire_valid),
      .retire_id_o       (retire_id),
      .ctx_in_use_o      (ctx_in_use),
      .ev_fetch_req_o    (events[0]),
      .ev_override_s3_o  (events[1]),
      .ev_override_s4_o  (events[2]),
      .ev_misp_decode_o  (events[3]),
      .ev_misp_cond_o    (events[4]),
      .ev_misp_indirect_o(events[5]),
      .ev_misp_return_o  (events[6]),
      .ev_misp_other_o   (events[7]),
      .ev_commit_insns_o (commit_insns)
  );

  assign events[8] = 1'b0;

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // Checker view of the queue
  ftq_id_t oldest;
  ftq_id_t count;

  assign oldest = dut.u_checker.oldest_q;
  assign count  = dut.u_checker.next_q - dut.u_checker.oldest_q;

  function automatic logic live(ftq_id_t id);
    return ftq_id_t'(id - oldest) < count;
  endfunction

  function automatic logic made_final(ftq_id_t id);
    return dut.u_checker.final_q[id[FtqIdxBits-1:0]];
  endfunction

  // Follow the prediction pipeline: S1 allocates a free entry outside a flush, S3 and S4 write
  // and override blocks not yet final
  always_comb begin
    if (alloc_valid_i) assume (alloc_ready && !flush.valid);
    if (s3_valid_i) assume (live(s3_id_i) && !made_final(s3_id_i));
    if (final_valid_i) assume (live(final_id_i) && !made_final(final_id_i));
    assume (!s3_mark_i.replay);
    if (ovr_s3_i.valid) begin
      assume (live(ovr_s3_i.id) && !made_final(ovr_s3_i.id));
      assume (ovr_s3_i.src == SRC_S3 && !ovr_s3_i.whole);
    end
    if (ovr_s4_i.valid) begin
      assume (live(ovr_s4_i.id) && !made_final(ovr_s4_i.id));
      assume (ovr_s4_i.src == SRC_S4 && !ovr_s4_i.whole);
    end
  end

  // Redirect only final blocks still in flight whose response was taken, as the back-end rules
  // and predecode allow. A replayed block counts as taken once the response pointer passes it.
  function automatic logic delivered(ftq_id_t id);
    return ftq_id_t'(id - oldest) < ftq_id_t'(rsp_id - oldest);
  endfunction

  always_comb begin
    if (redir_valid_i) begin
      assume (live(redir_i.id) && made_final(redir_i.id) && delivered(redir_i.id));
      assume (!(retire_valid && retire_id == redir_i.id));
    end
    if (dec_redir_valid_i) begin
      assume (live(dec_redir_i.id) && made_final(dec_redir_i.id) && delivered(dec_redir_i.id));
      assume (!(retire_valid && retire_id == dec_redir_i.id));
    end
  end

  // Commit final blocks in order, none younger than a redirect of the same cycle
  always_comb begin
    for (int l = 0; l < CommitWidth; l++) begin
      if (commit_valid_i[l]) begin
        assume (live(commit_i[l].id) && made_final(commit_i[l].id) && delivered(commit_i[l].id));
      end
      if (l > 0 && commit_valid_i[l]) assume (commit_valid_i[l-1]);
      if (commit_valid_i[l] && redir_valid_i && ready_i) begin
        assume (ftq_id_t'(commit_i[l].id - oldest) < ftq_id_t'(redir_i.id - oldest) ||
                (commit_i[l].id == redir_i.id && (commit_i[l].off < redir_i.off ||
                 (commit_i[l].off == redir_i.off && !redir_i.cut_before))));
      end
    end
  end

`ifdef OL_FORMAL_NEED
  // Give targets two low bits of their own and zero above
  // The queue only stores and compares the targets that the need rule reads, so two bits are
  // enough to make a target equal to or differ from another, and the narrow values make the
  // bounded check reach a deeper cycle.
  localparam int unsigned TargetTagBits = 2;

  function automatic logic narrow(pc_t target);
    return target[$bits(pc_t)-1:TargetTagBits] == '0;
  endfunction

  always_comb begin
    assume (narrow(
        redir_i.target
    ) && narrow(
        final_pred_i.slot[0].target
    ) && narrow(
        final_pred_i.slot[1].target
    ) && narrow(
        final_meta_i.itt.target
    ));
    for (int r = 0; r < ResolvePorts; r++) assume (narrow(resolve_i[r].target));
  end

  // Resolve only branches of final blocks in flight whose response was taken, and none in the
  // cycle in which the last instruction of its block commits, as the back-end rules require
  logic [Entries-1:0] resolved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= '0;
    end else begin
      resolved_q <= '0;
      for (int r = 0; r < ResolvePorts; r++) begin
        if (resolve_valid_i[r]) resolved_q[resolve_i[r].id[FtqIdxBits-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < ResolvePorts; r++) begin
      if (resolve_valid_i[r]) begin
        assume (live(resolve_i[r].id) && made_final(resolve_i[r].id) &&
                delivered(resolve_i[r].id) && !dut.done[resolve_i[r].id[FtqIdxBits-1:0]]);
      end
    end
    for (int e = 0; e < Entries; e++) begin
      if (rst_ni && resolved_q[e]) assume (!dut.done[e]);
    end
  end

  // Remember the blocks that a back-end or decode redirect has cut, and the last back-end
  // redirect of each block
  logic [Entries-1:0] cut_q;
  logic [Entries-1:0] named_q;
  ol_redirect_t named_redir_q[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q   <= '0;
      named_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        cut_q[alloc_id[FtqIdxBits-1:0]]   <= 1'b0;
        named_q[alloc_id[FtqIdxBits-1:0]] <= 1'b0;
      end
      if (flush.valid && (flush.src == SRC_BACKEND || flush.src == SRC_DECODE)) begin
        cut_q[flush.id[FtqIdxBits-1:0]] <= 1'b1;
      end
      if (redir_valid_i && ready_i) named_q[redir_i.id[FtqIdxBits-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (redir_valid_i && ready_i) named_redir_q[redir_i.id[FtqIdxBits-1:0]] <= redir_i;
  end

  // Name an instruction that starts inside the block as it is cut so far, and never cut a block
  // past an earlier cut
  function automatic logic redirect_inside(ol_redirect_t redirect);
    ftq_idx_t e;
    blk_len_t cut;
    e = redirect.id[FtqIdxBits-1:0];
    cut = redirect.cut_before ? blk_len_t'(redirect.off) :
        blk_len_t'(redirect.off) + insn_parcels(redirect.rvc);
    return blk_len_t'(redirect.off) < dut.u_checker.len_q[e] &&
        (!cut_q[e] || cut <= dut.u_checker.len_q[e]);
  endfunction

  // Name, in a later back-end redirect of a block, the same instruction with the same kind and
  // size, or an older instruction that ends at or before it, and send no decode redirect for a
  // block that the back end has redirected
  always_comb begin
    if (redir_valid_i) assume (redirect_inside(redir_i));
    if (dec_redir_valid_i) begin
      assume (redirect_inside(dec_redir_i) && !named_q[dec_redir_i.id[FtqIdxBits-1:0]]);
    end
    if (rst_ni && redir_valid_i && named_q[redir_i.id[FtqIdxBits-1:0]]) begin
      ol_redirect_t earlier;
      earlier = named_redir_q[redir_i.id[FtqIdxBits-1:0]];
      assume ((redir_i.off == earlier.off && redir_i.rvc == earlier.rvc &&
               redir_i.kind == earlier.kind && !earlier.cut_before) ||
              blk_len_t'(redir_i.off) + insn_parcels(
          redir_i.rvc
      ) <= blk_len_t'(earlier.off));
    end
  end
`endif

  // Take responses only for owed requests and never in a kill cycle
  always_comb begin
    if (fetch_rsp_fire_i) assume (dut.u_checker.owed_q != '0 && !fetch_kill);
  end

  // Tie the queue's pointers and entry flags to the checker
  logic entries_match;
  ftq_id_t fetch_age;
  ftq_id_t rsp_age;

  assign fetch_age = dut.u_fetch.fetch_q - oldest;
  assign rsp_age   = dut.u_fetch.rsp_q - oldest;

  always_comb begin
    entries_match = 1'b1;
    for (int k = 0; k < Entries; k++) begin
      ftq_id_t id;
      ftq_idx_t e;
      logic owed;
      id = oldest + ftq_id_t'(k);
      e = id[FtqIdxBits-1:0];
      owed = ftq_id_t'(k) >= rsp_age && ftq_id_t'(k) < fetch_age;
      if (ftq_id_t'(k) < count) begin
        if (dut.final_q[e] != dut.u_checker.final_q[e]) entries_match = 1'b0;
        if (dut.replay_mask[e] != dut.u_checker.replay_q[e]) entries_match = 1'b0;
        if (dut.done[e] && !(dut.final_q[e] && ftq_id_t'(k) < rsp_age)) entries_match = 1'b0;
        if (dut.cut_q[e] && !(dut.final_q[e] && ftq_id_t'(k) < rsp_age)) entries_match = 1'b0;
        if (dut.u_checker.owed_q[e] != owed) entries_match = 1'b0;
        if (owed && (dut.u_checker.replay_q[e] || dut.u_checker.answered_q[e])) begin
          entries_match = 1'b0;
        end
        if (ftq_id_t'(k) >= fetch_age && dut.u_checker.answered_q[e]) entries_match = 1'b0;
      end else if (dut.u_checker.owed_q[e]) begin
        entries_match = 1'b0;
      end
    end
  end

  HeadMatches_A :
  assert property (@(posedge clk_i) !rst_ni || dut.head_q == oldest);

  HeadOneHotMatches_A :
  assert property (@(posedge clk_i) !rst_ni ||
                   dut.head_onehot_q == Entries'(1) << oldest[FtqIdxBits-1:0]);

  OccupiedMatches_A :
  assert property (@(posedge clk_i) !rst_ni || dut.occupied_q == (count != '0));

  TailMatches_A :
  assert property (@(posedge clk_i) !rst_ni || dut.tail_q == dut.u_checker.next_q);

  FetchPointersInOrder_A :
  assert property (@(posedge clk_i) !rst_ni || (rsp_age <= fetch_age && fetch_age <= count));

  LastBehindFetch_A :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_checker.last_valid_q ||
                   ftq_id_t'(dut.u_checker.last_id_q - oldest) < fetch_age);

  EntriesMatch_A :
  assert property (@(posedge clk_i) !rst_ni || entries_match);

  // Reach the cases the properties speak of, so that the assumptions leave them open
  logic backend_take;

  assign backend_take = redir_valid_i && ready_i;

  FullQueue_C :
  cover property (@(posedge clk_i) rst_ni && count == ftq_id_t'(Entries));

  RetireWithUpdate_C :
  cover property (@(posedge clk_i) rst_ni && retire_valid && upd_valid);

  RetireReplayed_C :
  cover property (@(posedge clk_i) rst_ni && retire_valid && upd_replay);

  BackendOverDecode_C :
  cover property (@(posedge clk_i) rst_ni && backend_take && dec_redir_valid_i);

  WholeFlush_C :
  cover property (@(posedge clk_i) rst_ni && flush.valid && flush.whole);

  Kill_C :
  cover property (@(posedge clk_i) rst_ni && fetch_kill);

  ResponseWhileRetiring_C :
  cover property (@(posedge clk_i) rst_ni && fetch_rsp_fire_i && retire_valid);

  // Leave the unchecked outputs open
  logic unused_outputs;
  assign unused_outputs = ^{alloc_id, fetch_req_valid, fetch_req, rsp_id, prefetch_valid, prefetch,
                            view_final, view_pred, view_mark, view_ctx, view_next_valid,
                            view_next_start, head, upd_valid, upd_replay, upd, ctx_in_use, events,
                            commit_insns};

endmodule
