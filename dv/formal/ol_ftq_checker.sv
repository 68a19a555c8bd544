// FTQ checker

module ol_ftq_checker
  import ol_pkg::*;
#(
    parameter int unsigned Entries = FtqEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input logic           alloc_ready_o,
    input ftq_id_t        alloc_id_o,
    input logic           alloc_valid_i,
    input ol_lpbuf_mark_t alloc_mark_i,
    input logic           s3_valid_i,
    input ftq_id_t        s3_id_i,
    input ol_lpbuf_mark_t s3_mark_i,
    input logic           final_valid_i,
    input ftq_id_t        final_id_i,
    input ol_pred_t       final_pred_i,
    input ol_meta_t       final_meta_i,

    input ol_flush_t    ovr_s3_i,
    input ol_flush_t    ovr_s4_i,
    input logic         dec_redir_valid_i,
    input ol_redirect_t dec_redir_i,
    input logic         redir_valid_i,
    input ol_redirect_t redir_i,
    input ol_flush_t    flush_o,

    input logic        [ResolvePorts-1:0] resolve_valid_i,
    input ol_resolve_t [ResolvePorts-1:0] resolve_i,
    input logic        [ CommitWidth-1:0] commit_valid_i,
    input ol_commit_t  [ CommitWidth-1:0] commit_i,

    input logic          fetch_req_valid_o,
    input logic          fetch_req_ready_i,
    input ol_fetch_req_t fetch_req_o,
    input logic          fetch_kill_o,
    input logic          fetch_rsp_fire_i,
    input ftq_id_t       rsp_id_o,

    input ftq_id_t head_o,
    input logic    upd_valid_o,
    input logic    retire_valid_o,
    input ftq_id_t retire_id_o
);

  typedef logic [Entries-1:0] entry_mask_t;

  // Entry index of a block ID, dropping the wrap bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ftq_idx_t idx_of(ftq_id_t id);
    return id[FtqIdxBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Expected oldest block and next block to allocate
  ftq_id_t oldest_q;
  ftq_id_t next_q;
  ftq_id_t count;

  assign count = next_q - oldest_q;

  function automatic ftq_id_t age_of(ftq_id_t id);
    return id - oldest_q;
  endfunction

  function automatic logic is_live(ftq_id_t id);
    return age_of(id) < count;
  endfunction

  // Per-entry state: held, made final, request accepted and owed, response taken, replayed
  entry_mask_t live_q;
  entry_mask_t final_q;
  entry_mask_t owed_q;
  entry_mask_t answered_q;
  entry_mask_t replay_q;

  // Events of this cycle as the ports show them
  logic alloc_fire;
  logic retire;
  logic flush;
  ftq_id_t flush_tail;
  logic req_fire;
  logic backend_take;
  logic decode_take;
  entry_mask_t removed;
  logic removes_owed;

  assign alloc_fire = alloc_valid_i && alloc_ready_o && !flush_o.valid;
  assign retire = retire_valid_o;
  assign flush = flush_o.valid;
  assign flush_tail = flush_o.whole ? flush_o.id : flush_o.id + ftq_id_t'(1);
  assign req_fire = fetch_req_valid_o && fetch_req_ready_i;
  assign backend_take = redir_valid_i && ready_i;
  assign decode_take = !backend_take && dec_redir_valid_i;

  // Find the entries the flush removes, the retiring one included
  always_comb begin
    removes_owed = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      ftq_idx_t distance;
      ftq_id_t  id;
      distance = ftq_idx_t'(e) - idx_of(oldest_q);
      id = oldest_q + ftq_id_t'(distance);
      removed[e] = flush && live_q[e] && age_of(id) >= age_of(flush_tail);
      if (removed[e] && owed_q[e]) removes_owed = 1'b1;
    end
  end

  // Find the oldest block whose request is owed a response
  logic owed_any;
  ftq_id_t owed_oldest;

  always_comb begin
    owed_any = 1'b0;
    owed_oldest = '0;
    for (int k = Entries - 1; k >= 0; k--) begin
      ftq_id_t id;
      id = oldest_q + ftq_id_t'(k);
      if (k < int'(count) && owed_q[idx_of(id)]) begin
        owed_any = 1'b1;
        owed_oldest = id;
      end
    end
  end

  // Last accepted request, forgotten once its block leaves or a kill rewinds fetch
  logic last_valid_q;
  ftq_id_t last_id_q;
  logic last_gone;

  assign last_gone = fetch_kill_o || (retire && retire_id_o == last_id_q) || (flush && age_of(
      last_id_q
  ) >= age_of(
      flush_tail
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_id_q <= '0;
    end else begin
      if (last_gone) last_valid_q <= 1'b0;
      if (req_fire) begin
        last_valid_q <= 1'b1;
        last_id_q <= fetch_req_o.id;
      end
    end
  end

  // Follow the queue from the allocation, retire and flush events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q <= '0;
      next_q <= '0;
      live_q <= '0;
      final_q <= '0;
      owed_q <= '0;
      answered_q <= '0;
      replay_q <= '0;
    end else begin
      oldest_q <= oldest_q + ftq_id_t'(retire);
      if (flush) next_q <= flush_tail;
      else next_q <= next_q + ftq_id_t'(alloc_fire);
      for (int e = 0; e < Entries; e++) begin
        if (retire && idx_of(retire_id_o) == ftq_idx_t'(e)) live_q[e] <= 1'b0;
        if (removed[e]) live_q[e] <= 1'b0;
        if (final_valid_i && idx_of(final_id_i) == ftq_idx_t'(e)) final_q[e] <= 1'b1;
        if (fetch_kill_o || removed[e]) owed_q[e] <= 1'b0;
        if (fetch_rsp_fire_i && idx_of(rsp_id_o) == ftq_idx_t'(e)) begin
          owed_q[e] <= 1'b0;
          answered_q[e] <= 1'b1;
        end
        if (req_fire && idx_of(fetch_req_o.id) == ftq_idx_t'(e)) owed_q[e] <= 1'b1;
        if (alloc_fire && idx_of(next_q) == ftq_idx_t'(e)) begin
          live_q[e] <= 1'b1;
          final_q[e] <= 1'b0;
          owed_q[e] <= 1'b0;
          answered_q[e] <= 1'b0;
          replay_q[e] <= alloc_mark_i.replay;
        end
      end
    end
  end

  // Check the live mask against the pointers
  logic live_matches;

  always_comb begin
    live_matches = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      ftq_idx_t distance;
      ftq_id_t  id;
      distance = ftq_idx_t'(e) - idx_of(oldest_q);
      id = oldest_q + ftq_id_t'(distance);
      if (live_q[e] != is_live(id)) live_matches = 1'b0;
    end
  end

  // Name the flush that the priority order selects
  ol_flush_t expected_flush;
  logic flush_matches;

  always_comb begin
    expected_flush = '0;
    if (backend_take) begin
      expected_flush.valid = 1'b1;
      expected_flush.src = SRC_BACKEND;
      expected_flush.id = redir_i.id;
      expected_flush.whole = redir_i.cut_before && redir_i.off == '0;
    end else if (decode_take) begin
      expected_flush.valid = 1'b1;
      expected_flush.src = SRC_DECODE;
      expected_flush.id = dec_redir_i.id;
      expected_flush.whole = dec_redir_i.cut_before && dec_redir_i.off == '0;
    end else if (ovr_s4_i.valid) begin
      expected_flush = ovr_s4_i;
    end else if (ovr_s3_i.valid) begin
      expected_flush = ovr_s3_i;
    end
    flush_matches = flush_o.valid == expected_flush.valid;
    if (expected_flush.valid) begin
      if (flush_o.src != expected_flush.src || flush_o.id != expected_flush.id ||
          flush_o.whole != expected_flush.whole) begin
        flush_matches = 1'b0;
      end
    end
  end

  // Request rules of the fetch port
  logic req_live;
  logic req_kept;
  logic req_in_order;
  logic req_first;
  logic rsp_in_order;

  assign req_live = is_live(fetch_req_o.id);
  assign req_kept = !flush || age_of(fetch_req_o.id) < age_of(flush_tail);
  assign req_in_order = !last_valid_q || age_of(fetch_req_o.id) > age_of(last_id_q);
  assign req_first = !owed_q[idx_of(
      fetch_req_o.id
  )] && !answered_q[idx_of(
      fetch_req_o.id
  )] && !replay_q[idx_of(
      fetch_req_o.id
  )];
  assign rsp_in_order = owed_any && rsp_id_o == owed_oldest;

  // Facts that decide whether an entry needs its commit update
  slot_info_t [1:0] slots_q[Entries];
  blk_len_t len_q[Entries];
  entry_mask_t itt_read_q;
  pc_t itt_target_q[Entries];
  logic [1:0] outcome_q[Entries];
  entry_mask_t cut_branch_q;
  parcel_t cut_pos_q[Entries];
  br_kind_t cut_kind_q[Entries];
  entry_mask_t target_valid_q;
  entry_mask_t target_slot_q;
  pc_t target_q[Entries];

  ol_redirect_t redir;
  logic redir_take;
  blk_len_t redir_cut;
  logic [1:0] redir_hit;
  logic [ResolvePorts-1:0] resolve_fire;
  logic [ResolvePorts-1:0][1:0] resolve_hit;

  assign redir = backend_take ? redir_i : dec_redir_i;
  assign redir_take = backend_take || decode_take;
  assign redir_cut = redir.cut_before ? blk_len_t'(redir.off) :
      blk_len_t'(redir.off) + insn_parcels(
      redir.rvc
  );

  // Match the redirect and the resolutions with the slots of their blocks
  // A resolution younger than a back-end redirect of its cycle is dropped.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_info_t slot;
      slot = slots_q[idx_of(redir.id)][s];
      redir_hit[s] = slot.valid && slot.pos == redir.off && slot.kind == redir.kind;
    end
    for (int l = 0; l < ResolvePorts; l++) begin
      logic younger;
      younger = age_of(resolve_i[l].id) > age_of(redir_i.id) ||
          (resolve_i[l].id == redir_i.id &&
           (resolve_i[l].off > redir_i.off ||
            (resolve_i[l].off == redir_i.off && redir_i.cut_before)));
      resolve_fire[l] = resolve_valid_i[l] && ready_i && !(backend_take && younger);
      for (int s = 0; s < 2; s++) begin
        slot_info_t slot;
        slot = slots_q[idx_of(resolve_i[l].id)][s];
        resolve_hit[l][s] = resolve_fire[l] && slot.valid && slot.pos == resolve_i[l].off &&
            slot.kind == resolve_i[l].kind;
      end
    end
  end

  // Record outcomes, the cut branch and the last indirect target given
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itt_read_q <= '0;
      cut_branch_q <= '0;
      target_valid_q <= '0;
      for (int e = 0; e < Entries; e++) begin
        outcome_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (alloc_fire && idx_of(next_q) == ftq_idx_t'(e)) begin
          outcome_q[e] <= '0;
          cut_branch_q[e] <= 1'b0;
          target_valid_q[e] <= 1'b0;
        end
        if (final_valid_i && idx_of(final_id_i) == ftq_idx_t'(e)) begin
          itt_read_q[e] <= final_meta_i.itt.read;
        end
        for (int l = 0; l < ResolvePorts; l++) begin
          if (idx_of(resolve_i[l].id) == ftq_idx_t'(e)) begin
            for (int s = 0; s < 2; s++) begin
              if (resolve_hit[l][s] && resolve_i[l].kind == BR_COND) outcome_q[e][s] <= 1'b1;
            end
            if (resolve_hit[l] != 2'b00 && is_indirect(resolve_i[l].kind)) begin
              target_valid_q[e] <= 1'b1;
            end
          end
        end
        if (backend_take && idx_of(redir_i.id) == ftq_idx_t'(e) && !redir_i.cut_before) begin
          for (int s = 0; s < 2; s++) begin
            if (redir_hit[s] && redir_i.kind == BR_COND) outcome_q[e][s] <= 1'b1;
          end
          if (redir_hit != 2'b00 && is_indirect(redir_i.kind)) target_valid_q[e] <= 1'b1;
        end
        if (backend_take && idx_of(redir_i.id) == ftq_idx_t'(e)) begin
          cut_branch_q[e] <= redir_i.taken && redir_i.kind != BR_NONE && !redir_i.cut_before &&
              redir_hit == 2'b00;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (final_valid_i && idx_of(final_id_i) == ftq_idx_t'(e)) begin
        slots_q[e] <= final_pred_i.slot;
        len_q[e] <= final_pred_i.len;
        itt_target_q[e] <= final_meta_i.itt.target;
      end
      if (redir_take && idx_of(redir.id) == ftq_idx_t'(e)) len_q[e] <= redir_cut;
      for (int l = 0; l < ResolvePorts; l++) begin
        if (idx_of(
                resolve_i[l].id
            ) == ftq_idx_t'(e) && resolve_hit[l] != 2'b00 && is_indirect(
                resolve_i[l].kind
            )) begin
          target_slot_q[e] <= resolve_hit[l][1];
          target_q[e] <= resolve_i[l].target;
        end
      end
      if (backend_take && idx_of(redir_i.id) == ftq_idx_t'(e)) begin
        cut_pos_q[e]  <= redir_i.off;
        cut_kind_q[e] <= redir_i.kind;
        if (!redir_i.cut_before && redir_hit != 2'b00 && is_indirect(redir_i.kind)) begin
          target_slot_q[e] <= redir_hit[1];
          target_q[e] <= redir_i.target;
        end
      end
    end
  end

  // Decide whether the retiring entry needs an update
  logic update_needed;

  always_comb begin
    ftq_idx_t r;
    logic [1:0] below;
    logic cut_below;
    logic target_given;
    logic target_changed;
    r = idx_of(retire_id_o);
    for (int s = 0; s < 2; s++) begin
      below[s] = slots_q[r][s].valid && blk_len_t'(slots_q[r][s].pos) < len_q[r];
    end
    cut_below = cut_branch_q[r] && blk_len_t'(cut_pos_q[r]) < len_q[r];
    target_given = target_valid_q[r] && below[target_slot_q[r]];
    target_changed = target_given && target_q[r] != itt_target_q[r];
    update_needed = cut_below || target_changed ||
        ((target_given || (cut_below && is_indirect(cut_kind_q[r]))) && itt_read_q[r]);
    for (int s = 0; s < 2; s++) begin
      if (below[s] && slots_q[r][s].kind == BR_COND && outcome_q[r][s]) update_needed = 1'b1;
    end
  end

`ifdef FORMAL
  // Allocation and occupancy
  CountInRange_A :
  assert property (@(posedge clk_i) !rst_ni || count <= ftq_id_t'(Entries));

  ReadyWhenFree_A :
  assert property (@(posedge clk_i) !rst_ni || alloc_ready_o == (count != ftq_id_t'(Entries)));

  AllocInOrder_A :
  assert property (@(posedge clk_i) !rst_ni || !alloc_fire || alloc_id_o == next_q);

  AllocFree_A :
  assert property (@(posedge clk_i) !rst_ni || !alloc_fire || !live_q[idx_of(alloc_id_o)]);

  LiveMatches_A :
  assert property (@(posedge clk_i) !rst_ni || live_matches);

  HeadShown_A :
  assert property (@(posedge clk_i) !rst_ni || head_o == oldest_q);

  // Retirement and the update
  RetireOldest_A :
  assert property (@(posedge clk_i) !rst_ni || !retire ||
                   (count != '0 && retire_id_o == oldest_q && live_q[idx_of(
      retire_id_o
  )]));

  RetireFinal_A :
  assert property (@(posedge clk_i) !rst_ni || !retire || final_q[idx_of(retire_id_o)]);

  RetireNotFlushed_A :
  assert property (@(posedge clk_i) !rst_ni || !retire || !removed[idx_of(retire_id_o)]);

  UpdateOnRetire_A :
  assert property (@(posedge clk_i) !rst_ni || !upd_valid_o || retire);

`ifdef OL_FORMAL_NEED
  UpdateNeed_A :
  assert property (@(posedge clk_i) !rst_ni || !retire || upd_valid_o == update_needed);
`endif

  // Flush priority
  FlushPriority_A :
  assert property (@(posedge clk_i) !rst_ni || flush_matches);

  // Fetch requests and responses
  RequestLive_A :
  assert property (@(posedge clk_i) !rst_ni || !fetch_req_valid_o || (req_live && req_kept));

  RequestInOrder_A :
  assert property (@(posedge clk_i) !rst_ni || !req_fire || req_in_order);

  RequestOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !req_fire || req_first);

  ResponseInOrder_A :
  assert property (@(posedge clk_i) !rst_ni || !fetch_rsp_fire_i || rsp_in_order);

  KillExact_A :
  assert property (@(posedge clk_i) !rst_ni || fetch_kill_o == removes_owed);

  KillQuiet_A :
  assert property (@(posedge clk_i) !rst_ni || !fetch_kill_o || !fetch_req_valid_o);
`else
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= ftq_id_t'(Entries));

  ReadyWhenFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_ready_o == (count != ftq_id_t'(Entries)));

  AllocInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> alloc_id_o == next_q);

  AllocFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !live_q[idx_of(
      alloc_id_o
  )]);

  LiveMatches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_matches);

  HeadShown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_o == oldest_q);

  RetireOldest_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire |-> count != '0 && retire_id_o == oldest_q &&
                   live_q[idx_of(
      retire_id_o
  )]);

  RetireFinal_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> final_q[idx_of(retire_id_o)]);

  RetireNotFlushed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> !removed[idx_of(retire_id_o)]);

  UpdateOnRetire_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_o |-> retire);

  UpdateNeed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> upd_valid_o == update_needed);

  FlushPriority_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_matches);

  RequestLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_req_valid_o |-> req_live && req_kept);

  RequestInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> req_in_order);

  RequestOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_fire |-> req_first);

  ResponseInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_fire_i |-> rsp_in_order);

  KillExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_kill_o == removes_owed);

  KillQuiet_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_kill_o |-> !fetch_req_valid_o);
`endif

  // Leave the inputs that only the formal harness constrains
  logic unused_inputs;
  assign unused_inputs = ^{s3_valid_i, s3_id_i, s3_mark_i, ovr_s3_i, ovr_s4_i, commit_valid_i,
                           commit_i, final_pred_i, final_meta_i};

endmodule
