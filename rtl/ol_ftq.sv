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
    // The history and return-stack fields travel with the flushes, so the queue keeps only the
    // fields it reads later.
    output logic     alloc_ready_o,
    output ftq_id_t  alloc_id_o,
    input  logic     alloc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ol_pred_t alloc_pred_i,
    input  logic     s3_valid_i,
    input  ftq_id_t  s3_id_i,
    input  ol_pred_t s3_pred_i,
    input  logic     final_valid_i,
    input  ftq_id_t  final_id_i,
    input  ol_pred_t final_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ol_meta_t final_meta_i,

    // Loop buffer marks, the replay mark at allocation and the capture mark at S3
    input ol_lpbuf_mark_t alloc_mark_i,
    input ol_lpbuf_mark_t s3_mark_i,

    // Redirect sources and the flush broadcast
    input  ol_flush_t ovr_s3_i,
    input  ol_flush_t ovr_s4_i,
    input  logic      dec_redir_valid_i,
    input  redirect_t dec_redir_i,
    input  logic      dec_redir_ras_i,
    input  logic      redir_valid_i,
    input  redirect_t redir_i,
    input  pc_t       ras_restore_pc_i,
    output ol_flush_t redir_flush_o,
    output ol_flush_t flush_o,

    // Resolutions and commit
    input logic     [ResolvePorts-1:0] resolve_valid_i,
    input resolve_t [ResolvePorts-1:0] resolve_i,
    input logic     [ CommitWidth-1:0] commit_valid_i,
    input commit_t  [ CommitWidth-1:0] commit_i,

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

    // Entry view for predecode, with the block to view in the next cycle
    input  ftq_id_t        view_id_i,
    input  ftq_id_t        view_next_id_i,
    output logic           view_final_o,
    output ol_pred_t       view_pred_o,
    output ol_lpbuf_mark_t view_mark_o,
    output ctx_id_t        view_ctx_o,
    output logic           view_next_valid_o,
    output pc_t            view_next_start_o,
    output ftq_id_t        head_o,

    // Training and retirement
    output logic                    upd_valid_o,
    output logic                    upd_replay_o,
    output ol_update_t              upd_o,
    output logic                    retire_valid_o,
    output ftq_id_t                 retire_id_o,
    output logic       [CtxIds-1:0] ctx_in_use_o,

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

  localparam int unsigned Entries = Cfg.ftq_entries;

  // Prediction fields that the queue reads after allocation, apart from the slots
  typedef struct packed {
    pc_t      start;
    blk_len_t len;
    logic     taken;
    logic     tslot;
  } entry_pred_t;

  // Queue pointers (block IDs with wrap bit)
  ftq_id_t head_q, head_d;
  ftq_id_t tail_q, tail_d;
  ftq_id_t used;

  // Entry storage
  // The start, length and slot kinds and positions stay in flops, because a redirect, two
  // resolutions and four commit lanes read them in the cycle their IDs arrive on the ports. Of the
  // slots only these fields are read here, so synthesis keeps no slot target in flops. Readers
  // that know their entry a cycle ahead take the start and the next address from register files.
  // Context IDs and loop-buffer marks stay in flops, because the in-use mask and the fetch skip
  // read every entry in every cycle.
  entry_pred_t pred_q[Entries];
  slot_info_t [1:0] slot_q[Entries];
  ctx_id_t ctx_q[Entries];
  ol_lpbuf_mark_t mark_q[Entries];
  logic [Entries-1:0] replay_mask;
  logic [Entries-1:0] final_q;
  logic [Entries-1:0] done;
  logic [Entries-1:0] cut_q;
  logic [Entries-1:0] live_mask;

  // Pending next address from the return stack after a decode redirect
  logic ras_fix_q;
  ftq_idx_t ras_fix_idx_q;

  // Age of a block ID relative to the oldest entry
  function automatic ftq_id_t age_of(ftq_id_t id, ftq_id_t base);
    return id - base;
  endfunction

  // Entry index of a block ID, dropping the wrap bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ftq_idx_t idx_of(ftq_id_t id);
    return id[FtqIdxBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Readers of the block start copies
  localparam int unsigned StartFetch = 0;
  localparam int unsigned StartHint = 1;
  localparam int unsigned StartHintAhead = 2;
  localparam int unsigned StartViewNext = 3;
  localparam int unsigned StartPrevious = 4;
  localparam int unsigned StartReaders = 5;
  localparam int unsigned ForwardReaders = StartPrevious;

  pc_t [StartReaders-1:0] start_read;

  // Queue occupancy and allocation
  logic flush_take;
  ftq_id_t flush_tail;
  logic alloc_fire;

  assign used = tail_q - head_q;
  assign alloc_ready_o = used != ftq_id_t'(Entries);
  assign alloc_id_o = tail_q;
  assign alloc_fire = alloc_valid_i && alloc_ready_o && !flush_take;

  // Note at allocation whether a block starts where the previous one ends, so that it can inherit
  // the second half of an instruction that straddles out of that block
  // Compare only with a live previous block. Its row was written at its allocation, whereas the
  // row before the tail of an empty queue may never have been written since reset.
  logic [Entries-1:0] contiguous_q;
  ftq_idx_t prev_idx;
  logic alloc_contiguous;

  assign prev_idx = idx_of(tail_q) - ftq_idx_t'(1);
  assign alloc_contiguous = used != '0 &&
      alloc_pred_i.start == start_read[StartPrevious] + pc_t'(pred_q[prev_idx].len);

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      contiguous_q[idx_of(tail_q)] <= alloc_contiguous;
    end
  end

  // Mark live entries
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      live_mask[e] = {1'b0, ftq_idx_t'(e) - idx_of(head_q)} < used;
    end
  end

  // Select the flush of this cycle
  logic backend_take;
  logic decode_take;
  logic s4_take;
  logic s3_take;
  logic redir_take;

  assign backend_take = redir_valid_i && ready_i;
  assign decode_take = !backend_take && dec_redir_valid_i;
  assign s4_take = !backend_take && !dec_redir_valid_i && ovr_s4_i.valid;
  assign s3_take = !backend_take && !dec_redir_valid_i && !ovr_s4_i.valid && ovr_s3_i.valid;
  assign redir_take = backend_take || decode_take;

  // Form the flush of each redirect source from its own entry read
  // Each source reads its named block and forms its flush from registered inputs alone, so the
  // ready input and the decode valid only select between two prepared results.
  // The cause and context of a redirect are read by the flush formation and by ol_ctl
  /* verilator lint_off UNUSEDSIGNAL */
  redirect_t redir;
  /* verilator lint_on UNUSEDSIGNAL */
  ftq_idx_t redir_idx;
  blk_len_t redir_len;
  blk_len_t redir_cut;
  logic redir_whole;
  logic redir_taken;
  logic redir_cond;
  logic [1:0] redir_slot_hit;
  ol_flush_t redir_flush;
  ftq_idx_t backend_idx;
  ftq_idx_t decode_idx;
  ol_flush_t backend_flush;
  ol_flush_t decode_flush;
  localparam int unsigned FlushBits = $bits(ol_flush_t);
  logic [FlushBits-1:0] backend_gated;
  logic [FlushBits-1:0] decode_gated;
  blk_len_t [1:0] source_cut;
  logic [1:0] source_whole;
  logic [1:0] source_taken;
  logic [1:0] source_cond;
  logic [1:0][1:0] source_slot_hit;

  assign redir = backend_take ? redir_i : dec_redir_i;
  assign redir_idx = idx_of(redir.id);
  assign redir_len = pred_q[redir_idx].len;
  assign backend_idx = idx_of(redir_i.id);
  assign decode_idx = idx_of(dec_redir_i.id);

  ol_ftq_redirect #(
      .redirect_t(redirect_t)
  ) u_backend_redirect (
      .redir_i   (redir_i),
      .backend_i (1'b1),
      .ras_i     (1'b0),
      .start_i   (pred_q[backend_idx].start),
      .slots_i   (slot_q[backend_idx]),
      .flush_o   (backend_flush),
      .cut_o     (source_cut[0]),
      .whole_o   (source_whole[0]),
      .taken_o   (source_taken[0]),
      .cond_o    (source_cond[0]),
      .slot_hit_o(source_slot_hit[0])
  );

  ol_ftq_redirect #(
      .redirect_t(redirect_t)
  ) u_decode_redirect (
      .redir_i   (dec_redir_i),
      .backend_i (1'b0),
      .ras_i     (dec_redir_ras_i),
      .start_i   (pred_q[decode_idx].start),
      .slots_i   (slot_q[decode_idx]),
      .flush_o   (decode_flush),
      .cut_o     (source_cut[1]),
      .whole_o   (source_whole[1]),
      .taken_o   (source_taken[1]),
      .cond_o    (source_cond[1]),
      .slot_hit_o(source_slot_hit[1])
  );

  // Pick the redirect that is taken
  // The flush is picked by gating and OR rather than a multiplexer, because synthesis otherwise
  // shares the two formations behind a multiplexed entry read and puts the pick in front of it.
  assign backend_gated = backend_flush & {FlushBits{backend_take}};
  assign decode_gated = decode_flush & {FlushBits{!backend_take}};
  assign redir_flush = ol_flush_t'(backend_gated | decode_gated);
  assign redir_cut = backend_take ? source_cut[0] : source_cut[1];
  assign redir_whole = backend_take ? source_whole[0] : source_whole[1];
  assign redir_taken = backend_take ? source_taken[0] : source_taken[1];
  assign redir_cond = backend_take ? source_cond[0] : source_cond[1];
  assign redir_slot_hit = backend_take ? source_slot_hit[0] : source_slot_hit[1];

  // Offer the redirect flush apart, valid when taken
  // Receivers that restore pick it, S4 or S3 themselves, so its fields need not wait for the
  // override decisions.
  always_comb begin
    redir_flush_o = redir_flush;
    redir_flush_o.valid = redir_take;
  end

  // Broadcast the flush
  // The S3 override valid arrives last, so it selects only between its own flush and the flush
  // of the earlier sources, which is empty when none of them is taken.
  ol_flush_t early_flush;
  logic early_take;

  assign early_take = redir_take || ovr_s4_i.valid;

  always_comb begin
    if (redir_take) begin
      early_flush = redir_flush;
    end else if (ovr_s4_i.valid) begin
      early_flush = ovr_s4_i;
    end else begin
      early_flush = '0;
    end
  end

  // The valid output takes its own OR gate, because the select of the fields fans out to every
  // flush bit and to the pointers, and its buffering took most of the S3 override budget.
  always_comb begin
    flush_o = !early_take && ovr_s3_i.valid ? ovr_s3_i : early_flush;
    flush_o.valid = early_take || ovr_s3_i.valid;
  end

  assign flush_take = flush_o.valid;
  assign flush_tail = flush_o.whole ? flush_o.id : flush_o.id + ftq_id_t'(1);

  // Resolutions, minus those younger than a same-cycle back-end redirect
  logic [ResolvePorts-1:0] resolve_fire;
  slot_info_t [ResolvePorts-1:0][1:0] resolve_slots;

  always_comb begin
    for (int l = 0; l < ResolvePorts; l++) begin
      logic younger;
      younger = age_of(resolve_i[l].id, head_q) > age_of(redir_i.id, head_q) ||
          (resolve_i[l].id == redir_i.id &&
           (resolve_i[l].off > redir_i.off ||
            (resolve_i[l].off == redir_i.off && redir_i.cut_before)));
      resolve_fire[l] = resolve_valid_i[l] && ready_i && !(backend_take && younger);
      resolve_slots[l] = slot_q[idx_of(resolve_i[l].id)];
    end
  end

  // Follow the head with a one-hot pointer
  // The retiring entry is read through this pointer, because the binary head index fans out to
  // every entry and its buffering took about 900 ps of the cycle.
  typedef logic [Entries-1:0] entry_mask_t;
  entry_mask_t head_onehot_q;
  logic retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_onehot_q <= entry_mask_t'(1);
    end else if (retire) begin
      head_onehot_q <= {head_onehot_q[Entries-2:0], head_onehot_q[Entries-1]};
    end
  end

  // Keep the occupancy check in a register
  logic occupied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= 1'b0;
    end else begin
      occupied_q <= tail_d != head_d;
    end
  end

  // Retire the oldest entry once it is done
  ftq_idx_t head_idx;
  blk_len_t head_len;
  logic head_replay;

  always_comb begin
    retire = 1'b0;
    head_len = '0;
    head_replay = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (head_onehot_q[e]) begin
        retire |= occupied_q && done[e];
        head_len |= pred_q[e].len;
        head_replay |= mark_q[e].replay;
      end
    end
  end

  assign head_idx = idx_of(head_q);
  assign head_d   = head_q + ftq_id_t'(retire);

  // Select the entries each event writes
  logic [Entries-1:0] alloc_sel;
  logic [Entries-1:0] redir_sel;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      alloc_sel[e] = alloc_fire && idx_of(tail_q) == ftq_idx_t'(e);
      redir_sel[e] = redir_take && redir_idx == ftq_idx_t'(e);
    end
  end

  // Update entry control flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
      cut_q   <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (alloc_sel[e]) begin
          final_q[e] <= 1'b0;
          cut_q[e]   <= 1'b0;
        end
        if (final_valid_i && idx_of(final_id_i) == ftq_idx_t'(e)) begin
          final_q[e] <= 1'b1;
        end
        if (redir_sel[e]) begin
          cut_q[e] <= 1'b1;
        end
      end
    end
  end

  // Track commits and the entries they finish
  blk_len_t [Entries-1:0] entry_len;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_len[e] = pred_q[e].len;
    end
  end

  ol_ftq_commit #(
      .Cfg       (Cfg),
      .redirect_t(redirect_t),
      .commit_t  (commit_t),
      .resolve_t (resolve_t)
  ) u_commit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (ready_i),
      .head_i           (head_q),
      .used_i           (used),
      .retire_i         (retire),
      .alloc_sel_i      (alloc_sel),
      .len_i            (entry_len),
      .cut_i            (cut_q),
      .contiguous_i     (contiguous_q),
      .final_i          (final_q),
      .redir_take_i     (redir_take),
      .backend_i        (backend_take),
      .redir_i          (redir),
      .redir_cut_i      (redir_cut),
      .redir_whole_i    (redir_whole),
      .flush_take_i     (flush_take),
      .flush_tail_i     (flush_tail),
      .resolve_fire_i   (resolve_fire),
      .resolve_i        (resolve_i),
      .commit_valid_i   (commit_valid_i),
      .commit_i         (commit_i),
      .done_o           (done),
      .ev_commit_insns_o(ev_commit_insns_o)
  );

  // Write predictions, context IDs and redirect corrections
  // Slots, taken slot and next address are read only once the block is final, so the allocation
  // and the S3 write leave them alone. The length is read by the next allocation.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (alloc_sel[e]) begin
        pred_q[e].start <= alloc_pred_i.start;
        pred_q[e].len <= alloc_pred_i.len;
        ctx_q[e] <= ctx_i;
      end
      if (s3_valid_i && idx_of(s3_id_i) == ftq_idx_t'(e)) begin
        pred_q[e].len <= s3_pred_i.len;
      end
      if (alloc_sel[e]) begin
        mark_q[e] <= alloc_mark_i;
      end
      if (s3_valid_i && idx_of(s3_id_i) == ftq_idx_t'(e)) begin
        mark_q[e].capture <= mark_q[e].capture || s3_mark_i.capture;
        mark_q[e].replay  <= mark_q[e].replay || s3_mark_i.replay;
        if (s3_mark_i.capture) begin
          mark_q[e].index <= s3_mark_i.index;
        end
      end
      if (final_valid_i && idx_of(final_id_i) == ftq_idx_t'(e)) begin
        pred_q[e].len <= final_pred_i.len;
        slot_q[e] <= final_pred_i.slot;
        pred_q[e].taken <= final_pred_i.taken;
        pred_q[e].tslot <= final_pred_i.tslot;
      end
      if (redir_sel[e]) begin
        pred_q[e].len   <= redir_cut;
        pred_q[e].taken <= redir_taken;
        pred_q[e].tslot <= redir_taken && redir_slot_hit[1];
      end
    end
  end

  // Take the return-stack value as next address one cycle after a decode redirect
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ras_fix_q <= 1'b0;
      ras_fix_idx_q <= '0;
    end else begin
      ras_fix_q <= decode_take && dec_redir_ras_i;
      ras_fix_idx_q <= redir_idx;
    end
  end

  // Give every flush source its own tail for the fetch pointers
  // The fetch pointers take the S3 override valid apart, as the last term of the kill and the
  // request valid.
  logic [3:0] source_take;
  logic [3:0] fetch_take;
  ftq_id_t [3:0] source_tail;

  always_comb begin
    source_take[SRC_BACKEND] = backend_take;
    source_take[SRC_DECODE] = decode_take;
    source_take[SRC_S4] = s4_take;
    source_take[SRC_S3] = s3_take;
    fetch_take = source_take;
    fetch_take[SRC_S3] = !backend_take && !dec_redir_valid_i && !ovr_s4_i.valid;
    source_tail[SRC_BACKEND] = redir_i.id + ftq_id_t'(!(redir_i.cut_before && redir_i.off == '0));
    source_tail[SRC_DECODE] = dec_redir_i.id + ftq_id_t'(!(dec_redir_i.cut_before &&
                                                              dec_redir_i.off == '0));
    source_tail[SRC_S4] = ovr_s4_i.id + ftq_id_t'(!ovr_s4_i.whole);
    source_tail[SRC_S3] = ovr_s3_i.id + ftq_id_t'(!ovr_s3_i.whole);
  end

  // Replayed blocks are served by the loop buffer and send no request
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      replay_mask[e] = mark_q[e].replay;
    end
  end

  // Fetch requests, kill and prefetch hints
  ftq_id_t fetch_id;
  ftq_id_t fetch_next_id;
  ftq_id_t prefetch_id;
  ftq_id_t prefetch_next_id;
  logic prefetch_ahead;
  logic fetch_fire;
  logic alloc_request;
  logic fetch_read;
  logic hint_read;
  logic [ForwardReaders-1:0] start_forward_q;

  // Replayed allocations want no request
  assign alloc_request = alloc_ready_o && !alloc_mark_i.replay;

  ol_ftq_fetch u_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (ready_i),
      .head_i            (head_q),
      .tail_i            (tail_q),
      .replay_i          (replay_mask),
      .flush_take_i      (fetch_take),
      .late_valid_i      (ovr_s3_i.valid),
      .flush_tail_i      (source_tail),
      .alloc_request_i   (alloc_request),
      .req_forward_i     (start_forward_q[StartFetch]),
      .req_read_o        (fetch_read),
      .hint_read_o       (hint_read),
      .req_valid_o       (fetch_req_valid_o),
      .req_ready_i       (fetch_req_ready_i),
      .req_id_o          (fetch_id),
      .req_next_id_o     (fetch_next_id),
      .kill_o            (fetch_kill_o),
      .rsp_fire_i        (fetch_rsp_fire_i),
      .rsp_id_o          (rsp_id_o),
      .prefetch_valid_o  (prefetch_valid_o),
      .prefetch_ready_i  (prefetch_ready_i),
      .prefetch_ahead_o  (prefetch_ahead),
      .prefetch_id_o     (prefetch_id),
      .prefetch_next_id_o(prefetch_next_id)
  );

  always_comb begin
    fetch_req_o = '0;
    fetch_req_o.pc = start_read[StartFetch];
    fetch_req_o.id = fetch_id;
    prefetch_o = '0;
    prefetch_o.pc = prefetch_ahead ? start_read[StartHintAhead] : start_read[StartHint];
  end
  assign fetch_fire = fetch_req_valid_o && fetch_req_ready_i;

  // Advance pointers
  assign tail_d = flush_take ? flush_tail : tail_q + ftq_id_t'(alloc_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // Compare the announced block with the viewed one
  ftq_id_t view_next_id;
  logic view_stay;
  logic view_step;
  logic view_after_near;
  logic view_second_near;

  assign view_next_id = view_id_i + ftq_id_t'(1);
  assign view_stay = view_next_id_i == view_id_i;
  assign view_step = view_next_id_i == view_next_id;
  assign view_after_near = age_of(view_next_id, head_q) <= used;
  assign view_second_near = age_of(view_id_i + ftq_id_t'(2), head_q) <= used;

  // Copy the block start into one register file per reader that knows its entry a cycle ahead
  // An allocation to the row being read is forwarded, because the file returns the row as it was
  // before the write. The hint is either the held hint pointer or the block two after the fetch
  // pointer, and both rows are read, because forming the hint a cycle early puts the S3 override
  // and the whole hint rule in front of the read address.
  ftq_idx_t [StartReaders-1:0] start_raddr;
  logic [StartReaders-1:0] start_re;
  pc_t alloc_start_q;
  pc_t prev_start_q;
  logic prev_from_file_q;
  logic view_next_near;
  logic whole_possible;

  assign start_raddr[StartFetch] = idx_of(fetch_next_id);
  assign start_raddr[StartHint] = idx_of(prefetch_next_id);
  assign start_raddr[StartHintAhead] = idx_of(fetch_next_id) + ftq_idx_t'(2);
  assign start_raddr[StartViewNext] = idx_of(view_next_id_i) + ftq_idx_t'(1);
  assign start_raddr[StartPrevious] = idx_of(tail_d) - ftq_idx_t'(1);

  // Read only where the row can be used in the next cycle
  // The contiguity row is read only for a whole flush, which the offered redirects show before
  // the flush is selected. Every other flush and every allocation supply it directly.
  assign view_next_near = view_stay ? view_after_near : !view_step || view_second_near;
  assign whole_possible = (redir_valid_i && redir_i.cut_before && redir_i.off == '0) ||
      (dec_redir_valid_i && dec_redir_i.cut_before && dec_redir_i.off == '0);
  assign start_re[StartFetch] = fetch_read;
  assign start_re[StartHint] = hint_read;
  assign start_re[StartHintAhead] = hint_read;
  assign start_re[StartViewNext] = view_next_near;
  assign start_re[StartPrevious] = whole_possible;

  for (genvar r = 0; r < StartReaders; r++) begin : gen_start_file
    logic [$bits(pc_t)-1:0] rdata;

    ol_regfile #(
        .Depth(Entries),
        .Width($bits(pc_t))
    ) u_start (
        .clk_i  (clk_i),
        .we_i   (alloc_fire),
        .waddr_i(idx_of(tail_q)),
        .wdata_i(alloc_pred_i.start),
        .re_i   (start_re[r]),
        .raddr_i(start_raddr[r]),
        .rdata_o(rdata)
    );

    if (r < ForwardReaders) begin : gen_forward
      assign start_read[r] = start_forward_q[r] ? alloc_start_q : pc_t'(rdata);
    end else begin : gen_previous
      assign start_read[r] = prev_from_file_q ? pc_t'(rdata) : prev_start_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_forward_q <= '0;
    end else begin
      for (int r = 0; r < ForwardReaders; r++) begin
        start_forward_q[r] <= alloc_fire && idx_of(tail_q) == start_raddr[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      alloc_start_q <= alloc_pred_i.start;
    end
  end

  // Keep the start of the block before the tail
  // An allocation and a flush that keeps its block give it, and a whole flush leaves it to the
  // file read in the flush cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_from_file_q <= 1'b0;
    end else if (flush_take) begin
      prev_from_file_q <= flush_o.whole;
    end else if (alloc_fire) begin
      prev_from_file_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      prev_start_q <= alloc_pred_i.start;
    end else if (redir_take) begin
      prev_start_q <= pred_q[redir_idx].start;
    end else if (s4_take) begin
      prev_start_q <= final_pred_i.start;
    end else if (s3_take) begin
      prev_start_q <= s3_pred_i.start;
    end
  end

  // Read the retirement files only where the next head can have finished by the next cycle
  // Only commit lanes and redirects finish an entry.
  ftq_idx_t after_head_idx;
  logic retire_read;

  assign after_head_idx = idx_of(head_q) + ftq_idx_t'(1);
  assign retire_read = done[after_head_idx] || commit_valid_i != '0 || redir_valid_i ||
      dec_redir_valid_i;

  // Record outcomes and form the commit update
  ol_ftq_outcome #(
      .Cfg       (Cfg),
      .redirect_t(redirect_t),
      .resolve_t (resolve_t)
  ) u_outcome (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_fire),
      .alloc_id_i      (tail_q),
      .final_valid_i   (final_valid_i),
      .final_id_i      (final_id_i),
      .final_start_i   (final_pred_i.start),
      .final_slots_i   (final_pred_i.slot),
      .final_ctx_i     (ctx_q[idx_of(final_id_i)]),
      .final_meta_i    (final_meta_i),
      .resolve_fire_i  (resolve_fire),
      .resolve_i       (resolve_i),
      .resolve_slots_i (resolve_slots),
      .redir_valid_i   (redir_take),
      .backend_i       (backend_take),
      .redir_i         (redir),
      .redir_cond_i    (redir_cond),
      .redir_taken_i   (redir_taken),
      .redir_slot_hit_i(redir_slot_hit),
      .head_i          (head_q),
      .head_next_i     (head_d),
      .head_onehot_i   (head_onehot_q),
      .head_len_i      (head_len),
      .retire_i        (retire),
      .retire_read_i   (retire_read),
      .upd_valid_o     (upd_valid_o),
      .upd_o           (upd_o)
  );

  assign upd_replay_o = head_replay;
  assign retire_valid_o = retire;
  assign retire_id_o = head_q;

  // Read the start and slots of the next viewed block from a register file
  // Only predecode reads the slot targets, so they leave the flop array. A final write to the row
  // being read is forwarded, because the file returns the row as it was before the write.
  typedef struct packed {
    pc_t              start;
    slot_info_t [1:0] slot;
  } view_row_t;

  logic [$bits(view_row_t)-1:0] view_rdata;
  view_row_t view_wdata;
  view_row_t view_row;
  view_row_t view_forward_row_q;
  logic view_forward_q;
  logic view_read;

  assign view_wdata = '{start: final_pred_i.start, slot: final_pred_i.slot};

  // Read while the announced block is final
  // A final write to it in this cycle reaches both view outputs through forwarding. Predecode
  // announces the viewed block or the one after it, which are judged from registers, so the
  // announced ID only selects through two comparisons. Any other block, such as the tail left by
  // a flush, is read without a check, because its full decode put the late ID in front of a
  // 64-way select.
  logic view_step_final;

  assign view_step_final = view_next_valid_o && final_q[idx_of(view_next_id)];
  assign view_read = view_stay ? view_final_o : !view_step || view_step_final;

  ol_regfile #(
      .Depth(Entries),
      .Width($bits(view_row_t))
  ) u_view (
      .clk_i  (clk_i),
      .we_i   (final_valid_i),
      .waddr_i(idx_of(final_id_i)),
      .wdata_i(view_wdata),
      .re_i   (view_read),
      .raddr_i(idx_of(view_next_id_i)),
      .rdata_o(view_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_forward_q <= 1'b0;
    end else begin
      view_forward_q <= final_valid_i && idx_of(final_id_i) == idx_of(view_next_id_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_valid_i) begin
      view_forward_row_q <= view_wdata;
    end
  end

  assign view_row = view_forward_q ? view_forward_row_q : view_row_t'(view_rdata);

  // Keep the next address in a register file read for the next viewed block
  // A redirect wins the write port over a final write, whose block it removes. The return-stack
  // fix comes in the cycle after a decode redirect, which has emptied S2 to S4, so it meets no
  // final write.
  logic next_we;
  ftq_idx_t next_waddr;
  pc_t next_wdata;
  logic [$bits(pc_t)-1:0] next_rdata;
  logic next_forward_q;
  pc_t next_forward_pc_q;
  pc_t next_read;

  always_comb begin
    next_we = 1'b1;
    next_waddr = idx_of(final_id_i);
    next_wdata = final_pred_i.next;
    if (redir_take) begin
      next_waddr = redir_idx;
      next_wdata = redir.target;
    end else if (ras_fix_q) begin
      next_waddr = ras_fix_idx_q;
      next_wdata = ras_restore_pc_i;
    end else if (!final_valid_i) begin
      next_we = 1'b0;
    end
  end

  ol_regfile #(
      .Depth(Entries),
      .Width($bits(pc_t))
  ) u_next (
      .clk_i  (clk_i),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .re_i   (view_read),
      .raddr_i(idx_of(view_next_id_i)),
      .rdata_o(next_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_forward_q <= 1'b0;
    end else begin
      next_forward_q <= next_we && next_waddr == idx_of(view_next_id_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_we) begin
      next_forward_pc_q <= next_wdata;
    end
  end

  assign next_read = next_forward_q ? next_forward_pc_q : pc_t'(next_rdata);

  // Entry view for predecode
  ftq_idx_t view_idx;

  assign view_idx = idx_of(view_id_i);
  assign view_final_o = age_of(view_id_i, head_q) < used && final_q[view_idx];
  // Show only the fields that predecode takes, valid once the block is final
  always_comb begin
    view_pred_o = '0;
    view_pred_o.start = view_row.start;
    view_pred_o.len = pred_q[view_idx].len;
    view_pred_o.slot = view_row.slot;
    view_pred_o.taken = pred_q[view_idx].taken;
    view_pred_o.tslot = pred_q[view_idx].tslot;
    view_pred_o.next = next_read;
    if (ras_fix_q && ras_fix_idx_q == view_idx) begin
      view_pred_o.next = ras_restore_pc_i;
    end
  end
  assign view_ctx_o = ctx_q[view_idx];
  assign view_mark_o = mark_q[view_idx];
  assign view_next_valid_o = age_of(view_next_id, head_q) < used;
  assign view_next_start_o = start_read[StartViewNext];
  assign head_o = head_q;

  // Context IDs held by live entries
  always_comb begin
    ctx_in_use_o = '0;
    for (int e = 0; e < Entries; e++) begin
      if (live_mask[e]) begin
        ctx_in_use_o[ctx_q[e]] = 1'b1;
      end
    end
  end

  // Counted events
  logic mispredict;

  assign mispredict = backend_take && redir_i.cause == CAUSE_BRANCH;
  assign ev_fetch_req_o = fetch_fire;
  assign ev_override_s3_o = s3_take;
  assign ev_override_s4_o = s4_take;
  assign ev_misp_decode_o = decode_take;
  assign ev_misp_cond_o = mispredict && redir_i.kind == BR_COND;
  assign ev_misp_indirect_o = mispredict && is_indirect(redir_i.kind);
  assign ev_misp_return_o = mispredict && is_ret(redir_i.kind);
  assign ev_misp_other_o = mispredict && redir_i.kind != BR_COND && !is_indirect(
      redir_i.kind
  ) && !is_ret(
      redir_i.kind
  );

  // Assertions
`ifndef SYNTHESIS
  ol_flush_t picked_flush;
  ol_flush_t ordered_flush;
  blk_len_t picked_cut;
  logic picked_whole;
  logic picked_taken;
  logic picked_cond;
  logic [1:0] picked_slot_hit;

  // Form the redirect flush again from the picked redirect
  ol_ftq_redirect #(
      .redirect_t(redirect_t)
  ) u_picked_redirect (
      .redir_i   (redir),
      .backend_i (backend_take),
      .ras_i     (dec_redir_ras_i),
      .start_i   (pred_q[redir_idx].start),
      .slots_i   (slot_q[redir_idx]),
      .flush_o   (picked_flush),
      .cut_o     (picked_cut),
      .whole_o   (picked_whole),
      .taken_o   (picked_taken),
      .cond_o    (picked_cond),
      .slot_hit_o(picked_slot_hit)
  );

  // Order the sources as the flush priority does
  always_comb begin
    if (redir_take) begin
      ordered_flush = redir_flush;
    end else if (s4_take) begin
      ordered_flush = ovr_s4_i;
    end else if (s3_take) begin
      ordered_flush = ovr_s3_i;
    end else begin
      ordered_flush = '0;
    end
  end

  RedirectPick_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_take |-> redir_flush == picked_flush && redir_cut == picked_cut &&
      redir_whole == picked_whole && redir_taken == picked_taken && redir_cond == picked_cond &&
      redir_slot_hit == picked_slot_hit);
  FlushOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o == ordered_flush);

  ftq_id_t redir_age;
  ftq_id_t flush_age;
  ftq_id_t rsp_age;
  ftq_id_t s3_age;
  ftq_id_t final_age;
  ftq_idx_t s3_idx;
  ftq_idx_t final_idx;
  ftq_id_t resolve_age[ResolvePorts];
  ftq_idx_t resolve_idx[ResolvePorts];
  blk_len_t resolve_len[ResolvePorts];
  logic [Entries-1:0] pending_q;
  logic [Entries-1:0] flushed;

  assign redir_age = age_of(redir.id, head_q);
  assign flush_age = age_of(flush_o.id, head_q);
  assign rsp_age = age_of(rsp_id_o, head_q);
  assign s3_age = age_of(s3_id_i, head_q);
  assign final_age = age_of(final_id_i, head_q);
  assign s3_idx = idx_of(s3_id_i);
  assign final_idx = idx_of(final_id_i);

  always_comb begin
    for (int l = 0; l < ResolvePorts; l++) begin
      resolve_age[l] = age_of(resolve_i[l].id, head_q);
      resolve_idx[l] = idx_of(resolve_i[l].id);
      resolve_len[l] = pred_q[resolve_idx[l]].len;
      if (backend_take && redir_i.id == resolve_i[l].id) begin
        resolve_len[l] = redir_cut;
      end
    end
  end

  // Track every allocation until it retires or is flushed
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      flushed[e] = flush_take && live_mask[e] &&
          {1'b0, ftq_idx_t'(e) - head_idx} >= age_of(flush_tail, head_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if ((retire && head_idx == ftq_idx_t'(e)) || flushed[e]) begin
          pending_q[e] <= 1'b0;
        end
        if (alloc_sel[e]) begin
          pending_q[e] <= 1'b1;
        end
      end
    end
  end

  AllocOnlyWhenFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_ready_o);
  AllocNotInFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !flush_take);
  AllocNotPending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !pending_q[idx_of(
      tail_q
  )]);
  RetireOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> pending_q[head_idx]);
  LiveIsPending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (live_mask & ~pending_q) == '0);
  UsedInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= ftq_id_t'(Entries));

  // Prediction writes keep the block start
  S3WriteLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_i |-> s3_age < used && s3_pred_i.start == pred_q[s3_idx].start);
  FinalWriteLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_i |-> final_age < used && !final_q[final_idx] &&
      final_pred_i.start == pred_q[final_idx].start);

  // Redirects name a live, final block and an instruction inside it
  RedirectLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_take |-> redir_age < used && final_q[redir_idx] && !done[redir_idx] &&
      blk_len_t'(redir.off) < redir_len);
  RedirectResponded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_take && !mark_q[redir_idx].replay |-> redir_age < rsp_age);
  ReplayMarkAlone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_i && s3_mark_i.capture |-> !mark_q[s3_idx].replay);
  OverrideLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (s3_take || s4_take) |-> flush_age < used);
  RedirectRestartsFetch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_take |=> fetch_req_o.id == tail_q && rsp_id_o == tail_q);

  // Resolutions stay inside their blocks
  for (genvar l = 0; l < ResolvePorts; l++) begin : gen_resolve_asserts
    ResolveLive_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        resolve_fire[l] |-> resolve_age[l] < used && final_q[resolve_idx[l]] &&
        !done[resolve_idx[l]] && blk_len_t'(resolve_i[l].off) < resolve_len[l]);
  end

  // Fetch payload follows its block ID
  FetchReqStable_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_req_valid_o && !fetch_req_ready_i |=> !fetch_req_valid_o || $stable(
      fetch_req_o
  ));

  // The one-hot head and the occupancy flag follow the pointers
  HeadOneHot_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_onehot_q == entry_mask_t'(1) << head_idx);
  Occupied_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied_q == (head_q != tail_q));

  // Retirement takes a final entry
  RetireFinal_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> final_q[head_idx]);
  // Writes that lose the next-address port belong to blocks the same flush removes
  NextFinalDisplaced_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      final_valid_i && (redir_take || ras_fix_q) |->
      flush_take && final_age >= age_of(
      flush_tail, head_q
  ));
  NextFixDisplaced_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ras_fix_q && redir_take |-> redir_idx == ras_fix_idx_q ||
      {1'b0, ras_fix_idx_q - head_idx} >= age_of(
      flush_tail, head_q
  ));

  // Predecode names the viewed block a cycle ahead
  ViewAnnounced_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> view_id_i == $past(
      view_next_id_i
  ));
  // Register file rows that a port or the allocation uses were read in the cycle before
  ftq_idx_t fetch_idx;
  ftq_idx_t prefetch_idx;
  ftq_idx_t view_after_idx;
  logic view_forwarded;
  logic view_read_q;

  assign fetch_idx = idx_of(fetch_id);
  assign prefetch_idx = idx_of(prefetch_id);
  assign view_after_idx = idx_of(view_next_id);
  assign view_forwarded = view_forward_q && next_forward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_read_q <= 1'b0;
    end else begin
      view_read_q <= view_read;
    end
  end

  FetchStartRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_req_valid_o |-> fetch_req_o.pc == pred_q[fetch_idx].start);
  HintStartRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_valid_o |-> prefetch_o.pc == pred_q[prefetch_idx].start);
  ViewNextStartRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_next_valid_o |-> view_next_start_o == pred_q[view_after_idx].start);
  ContiguityRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_fire && used != '0 |-> start_read[StartPrevious] == pred_q[prev_idx].start);
  ViewRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_final_o |-> view_row.start == pred_q[view_idx].start);
  // The two comparisons agree with a full decode of the announced block
  ViewReadDecode_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_stay || view_step |-> view_read == (age_of(
      view_next_id_i, head_q
  ) < used && final_q[idx_of(
      view_next_id_i
  )]));
  ViewNearDecode_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_stay || view_step |-> view_next_near == (age_of(
      view_next_id_i + ftq_id_t'(1), head_q
  ) <= used));
  ViewReadEnabled_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_final_o && !view_forwarded |-> view_read_q);
  WholeFlushRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_take && flush_o.whole |-> whole_possible);
  SourceTail_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_take |-> source_tail[flush_o.src] == flush_tail && source_take[flush_o.src]);
`endif

endmodule
