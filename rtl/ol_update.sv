// Update queue and training writes

module ol_update
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type btb_req_t = ol_btb_upd_req_t,
    parameter type btb_rsp_t = ol_btb_upd_rsp_t,
    parameter type bim_req_t = ol_bim_upd_req_t,
    parameter type bim_rsp_t = ol_bim_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,
    input ol_sweep_t       sweep_i,

    // Arriving updates
    input  logic       commit_valid_i,
    input  ol_update_t commit_i,
    input  logic       decode_valid_i,
    input  ol_update_t decode_i,
    output logic       commit_drop_o,
    output logic       decode_drop_o,

    // BTB training port and region lookup
    output btb_req_t    btb_req_o,
    input  btb_rsp_t    btb_rsp_i,
    output upper_t      region_upper_o,
    output ctx_id_t     region_ctx_o,
    input  logic        region_hit_i,
    input  region_idx_t region_idx_i,

    // Bimodal training port
    output bim_req_t bim_req_o,
    input  bim_rsp_t bim_rsp_i,

    // Tagged-table, corrector and indirect-table training ports
    output ol_tage_upd_req_t [  TageTables-1:0] tage_req_o,
    input  ol_tage_upd_rsp_t [  TageTables-1:0] tage_rsp_i,
    output ol_sc_upd_req_t                      sc_req_o,
    input  ol_sc_upd_rsp_t                      sc_rsp_i,
    output ol_itt_upd_req_t  [IttageTables-1:0] itt_req_o,
    input  ol_itt_upd_rsp_t  [IttageTables-1:0] itt_rsp_i,

    // Starvation hold of S1
    output logic hold_o,

    // Updates that completed without a write
    output logic                    bim_silent_o,
    output logic [  TageTables-1:0] tage_silent_o,
    output logic                    sc_silent_o,
    output logic [IttageTables-1:0] itt_silent_o,

    // Status
    output logic              empty_o,
    output logic [CtxIds-1:0] ctx_in_use_o
);

  localparam int unsigned QueueDepth = Cfg.update_queue;
  localparam int unsigned QueueIdxBits = $clog2(QueueDepth);

  // Arrays in the pending mask of every entry
  localparam int unsigned ArrayBtb = 0;
  localparam int unsigned ArrayBim = 1;
  localparam int unsigned ArraySc = 2;
  localparam int unsigned ArrayTage = 3;
  localparam int unsigned ArrayItt = ArrayTage + TageTables;
  localparam int unsigned Arrays = ArrayItt + IttageTables;

  typedef logic [QueueIdxBits-1:0] queue_idx_t;
  typedef logic [QueueIdxBits:0] queue_count_t;
  typedef logic [QueueDepth-1:0] queue_mask_t;
  typedef logic [Arrays-1:0] array_mask_t;

  // Offset from head of the first set bit, QueueDepth when none is set
  function automatic queue_count_t first_from_head(queue_mask_t mask, queue_idx_t head);
    queue_count_t offset;
    offset = queue_count_t'(QueueDepth);
    for (int k = QueueDepth - 1; k >= 0; k--) begin
      if (mask[head+queue_idx_t'(k)]) begin
        offset = queue_count_t'(k);
      end
    end
    return offset;
  endfunction

  // Queue occupancy and the arrays each entry still needs, in flops because the context report
  // and the retirement search read every slot in each cycle
  ctx_id_t ctx_q[QueueDepth];
  queue_idx_t head_q;
  queue_count_t count_q;
  queue_mask_t live;
  queue_mask_t [Arrays-1:0] pend_q;
  queue_mask_t [Arrays-1:0] pend_next;

  // Arrivals
  logic commit_want;
  logic commit_push;
  logic decode_push;
  queue_idx_t commit_slot;
  queue_idx_t decode_slot;
  queue_count_t count_pushed;
  array_mask_t commit_need;
  array_mask_t kill;

  // Completions per array
  logic [Arrays-1:0] done;
  queue_idx_t [Arrays-1:0] done_idx;
  logic btb_hold;
  logic bim_hold;
  logic tage_hold;
  logic sc_hold;
  logic itt_hold;

  // Retirement from the head
  queue_mask_t busy;
  queue_mask_t busy_next;
  queue_mask_t busy_fixed;
  queue_mask_t [Arrays-1:0] pend_kept;
  queue_count_t fixed_offset;
  queue_count_t [Arrays-1:0] done_offset;
  logic [QueueDepth:0] leave_ready;
  logic [QueueDepth:0] leave_allowed;
  logic [QueueDepth:0][Arrays-1:0] leave_blocked;
  queue_count_t leave_count;
  queue_idx_t head_next;
  queue_count_t count_next;

  // Engines with nothing queued
  logic btb_empty;
  logic bim_empty;
  logic sc_empty;
  logic itt_empty;

  // Mark live queue positions
  always_comb begin
    queue_idx_t distance;
    for (int i = 0; i < QueueDepth; i++) begin
      distance = queue_idx_t'(i) - head_q;
      live[i]  = queue_count_t'(distance) < count_q;
    end
  end

  // Decide which arrivals fit, commit first
  assign commit_want = commit_valid_i && (commit_i.new_valid || |commit_i.cond_valid ||
      (commit_i.ind_valid && commit_i.meta.itt.read));
  assign commit_push = commit_want && count_q < queue_count_t'(QueueDepth);
  assign decode_push = decode_valid_i &&
      count_q + queue_count_t'(commit_push) < queue_count_t'(QueueDepth);
  assign commit_drop_o = commit_want && !commit_push;
  assign decode_drop_o = decode_valid_i && !decode_push;

  assign commit_slot = head_q + queue_idx_t'(count_q);
  assign decode_slot = commit_slot + queue_idx_t'(commit_push);
  assign count_pushed = count_q + queue_count_t'(commit_push) + queue_count_t'(decode_push);

  // Skip the work of arrays that are off or being flushed
  always_comb begin
    kill = '0;
    kill[ArrayBtb] = discard_i.btb || !enable_i.btb;
    kill[ArrayBim] = discard_i.tage || !enable_i.tage;
    kill[ArraySc] = discard_i.sc || !enable_i.sc;
    kill[ArrayTage+:TageTables] = {TageTables{discard_i.tage || !enable_i.tage}};
    kill[ArrayItt+:IttageTables] = {IttageTables{discard_i.ittage || !enable_i.ittage}};
  end

  // Store arrivals
  always_ff @(posedge clk_i) begin
    if (commit_push) begin
      ctx_q[commit_slot] <= commit_i.ctx;
    end
    if (decode_push) begin
      ctx_q[decode_slot] <= decode_i.ctx;
    end
  end

  // BTB, the only array with two arrivals per cycle
  assign commit_need[ArrayBtb] = commit_i.new_valid;

  ol_update_btb #(
      .Depth    (QueueDepth),
      .btb_req_t(btb_req_t),
      .btb_rsp_t(btb_rsp_t)
  ) u_btb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill[ArrayBtb]),
      .drop_i        (sweep_i.valid && sweep_i.mask.btb),
      .waypred_i     (enable_i.waypred),
      .push_valid_i  ({decode_push, commit_push && commit_need[ArrayBtb]}),
      .push_idx_i    ({decode_slot, commit_slot}),
      .push_upd_i    ({decode_i, commit_i}),
      .req_o         (btb_req_o),
      .rsp_i         (btb_rsp_i),
      .region_upper_o(region_upper_o),
      .region_ctx_o  (region_ctx_o),
      .region_hit_i  (region_hit_i),
      .region_idx_i  (region_idx_i),
      .done_o        (done[ArrayBtb]),
      .done_idx_o    (done_idx[ArrayBtb]),
      .hold_o        (btb_hold),
      .empty_o       (btb_empty)
  );

  // Bimodal
  ol_update_bim #(
      .Depth    (QueueDepth),
      .bim_req_t(bim_req_t),
      .bim_rsp_t(bim_rsp_t)
  ) u_bim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill[ArrayBim]),
      .drop_i      (sweep_i.valid && sweep_i.mask.tage),
      .push_valid_i(commit_push),
      .push_idx_i  (commit_slot),
      .push_upd_i  (commit_i),
      .need_o      (commit_need[ArrayBim]),
      .req_o       (bim_req_o),
      .rsp_i       (bim_rsp_i),
      .done_o      (done[ArrayBim]),
      .done_idx_o  (done_idx[ArrayBim]),
      .silent_o    (bim_silent_o),
      .hold_o      (bim_hold),
      .empty_o     (bim_empty)
  );

  // Tagged tables
  ol_update_tage #(
      .Depth(QueueDepth)
  ) u_tage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill[ArrayTage]),
      .drop_i      (sweep_i.valid && sweep_i.mask.tage),
      .push_valid_i(commit_push),
      .push_idx_i  (commit_slot),
      .push_upd_i  (commit_i),
      .need_o      (commit_need[ArrayTage+:TageTables]),
      .req_o       (tage_req_o),
      .rsp_i       (tage_rsp_i),
      .done_o      (done[ArrayTage+:TageTables]),
      .done_idx_o  (done_idx[ArrayTage+:TageTables]),
      .silent_o    (tage_silent_o),
      .hold_o      (tage_hold)
  );

  // Corrector
  ol_update_sc #(
      .Depth(QueueDepth)
  ) u_sc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill[ArraySc]),
      .drop_i      (sweep_i.valid && sweep_i.mask.sc),
      .push_valid_i(commit_push),
      .push_idx_i  (commit_slot),
      .push_upd_i  (commit_i),
      .need_o      (commit_need[ArraySc]),
      .req_o       (sc_req_o),
      .rsp_i       (sc_rsp_i),
      .done_o      (done[ArraySc]),
      .done_idx_o  (done_idx[ArraySc]),
      .silent_o    (sc_silent_o),
      .hold_o      (sc_hold),
      .empty_o     (sc_empty)
  );

  // Indirect tables
  ol_update_itt #(
      .Depth(QueueDepth)
  ) u_itt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill[ArrayItt]),
      .drop_i      (sweep_i.valid && sweep_i.mask.ittage),
      .push_valid_i(commit_push),
      .push_idx_i  (commit_slot),
      .push_upd_i  (commit_i),
      .need_o      (commit_need[ArrayItt+:IttageTables]),
      .req_o       (itt_req_o),
      .rsp_i       (itt_rsp_i),
      .done_o      (done[ArrayItt+:IttageTables]),
      .done_idx_o  (done_idx[ArrayItt+:IttageTables]),
      .silent_o    (itt_silent_o),
      .hold_o      (itt_hold),
      .empty_o     (itt_empty)
  );

  // Update the pending masks
  // pend_kept is the mask with the array's completion left out. A completion clears only the
  // bit at done_idx, so the two differ in that bit at most.
  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      pend_kept[a] = pend_q[a];
      pend_next[a] = pend_q[a];
      if (done[a]) begin
        pend_next[a][done_idx[a]] = 1'b0;
      end
      if (commit_push && commit_need[a]) begin
        pend_kept[a][commit_slot] = 1'b1;
        pend_next[a][commit_slot] = 1'b1;
      end
      if (a == ArrayBtb && decode_push) begin
        pend_kept[a][decode_slot] = 1'b1;
        pend_next[a][decode_slot] = 1'b1;
      end
      if (kill[a]) begin
        pend_kept[a] = '0;
        pend_next[a] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_next;
    end
  end

  // Prepare the retirement from the flops and the arrivals
  // An entry that no completion of this cycle can free blocks at fixed_offset, and the entry at
  // done_idx of array a blocks at done_offset[a] unless a completes. The grants reach the
  // completions late in the cycle, so they only pick among these prepared offsets.
  always_comb begin
    queue_mask_t clearable;
    queue_idx_t  distance;
    busy_fixed = '0;
    for (int a = 0; a < Arrays; a++) begin
      clearable = '0;
      clearable[done_idx[a]] = 1'b1;
      if (commit_push && commit_need[a] && commit_slot == done_idx[a]) begin
        clearable = '0;
      end
      if (decode_push && a == ArrayBtb && decode_slot == done_idx[a]) begin
        clearable = '0;
      end
      busy_fixed |= pend_kept[a] & ~clearable;
      distance = done_idx[a] - head_q;
      done_offset[a] = (pend_kept[a] & clearable) != '0 ? queue_count_t'(distance) :
          queue_count_t'(QueueDepth);
    end
  end

  assign fixed_offset = first_from_head(busy_fixed, head_q);

  // Mark how many entries may leave, the first k when leave_allowed[k] is set
  always_comb begin
    for (int k = 0; k <= QueueDepth; k++) begin
      leave_ready[k] = queue_count_t'(k) <= fixed_offset && queue_count_t'(k) <= count_pushed;
      for (int a = 0; a < Arrays; a++) begin
        leave_blocked[k][a] = done_offset[a] < queue_count_t'(k);
      end
      leave_allowed[k] = leave_ready[k] && (leave_blocked[k] & ~done) == '0;
    end
  end

  // Pick the next head and count among the prepared sums
  always_comb begin
    leave_count = '0;
    head_next   = head_q;
    count_next  = count_pushed;
    for (int k = 1; k <= QueueDepth; k++) begin
      if (leave_allowed[k]) begin
        leave_count = queue_count_t'(k);
        head_next   = head_q + queue_idx_t'(k);
        count_next  = count_pushed - queue_count_t'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_next;
      count_q <= count_next;
    end
  end

  // Collect the busy entries for the checks
  always_comb begin
    busy = '0;
    busy_next = '0;
    for (int a = 0; a < Arrays; a++) begin
      busy |= pend_q[a];
      busy_next |= pend_next[a];
    end
  end

  // Hold S1 when an array's oldest update starves
  assign hold_o  = btb_hold || bim_hold || tage_hold || sc_hold || itt_hold;

  // Report status
  assign empty_o = count_q == '0;

  always_comb begin
    ctx_in_use_o = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (live[i]) begin
        ctx_in_use_o[ctx_q[i]] = 1'b1;
      end
    end
  end

  // Enables, flushes and sweeps of other structures do not reach the queue
  logic unused_controls;
  assign unused_controls = ^{
    enable_i.ubtb,
    enable_i.loop,
    enable_i.ras,
    enable_i.lpbuf,
    enable_i.filter,
    discard_i.ubtb,
    discard_i.loop,
    discard_i.ras,
    discard_i.lpbuf,
    sweep_i.row,
    sweep_i.ctx_only,
    sweep_i.phase,
    sweep_i.ctx,
    sweep_i.mask.ubtb,
    sweep_i.mask.loop,
    sweep_i.mask.ras,
    sweep_i.mask.lpbuf
  };

  // Assertions
`ifndef SYNTHESIS
  // The prepared retirement equals the search over the next pending masks
  queue_count_t leave_search;

  assign leave_search = first_from_head(
      busy_next, head_q
  ) < count_pushed ? first_from_head(
      busy_next, head_q
  ) : count_pushed;

  LeaveMatchesSearch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_count == leave_search);

  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= queue_count_t'(QueueDepth));

  PendingOnlyLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy & ~live) == '0);

  CommitDropOnlyFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_drop_o |-> count_q == queue_count_t'(QueueDepth));

  DecodeDropOnlyFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decode_drop_o |-> count_q + queue_count_t'(commit_push) ==
                   queue_count_t'(QueueDepth));

  DecodeCarriesBranch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_valid_i |-> decode_i.new_valid);

  for (genvar a = 0; a < Arrays; a++) begin : g_done_check
    DoneOnlyPending_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done[a] |-> pend_q[a][done_idx[a]]);
  end

  EmptyArraysIdle_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   empty_o |-> btb_empty && bim_empty && sc_empty && itt_empty);
`endif

endmodule
