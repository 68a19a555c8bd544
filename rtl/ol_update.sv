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
  typedef logic [QueueIdxBits:0] queue_ptr_t;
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
  queue_ptr_t head_past_q;
  queue_idx_t head_q;
  queue_idx_t tail_q;
  logic tail_wrap_q;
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
  queue_count_t leave_offset;
  queue_count_t leave_count;
  queue_ptr_t head_ptr;
  queue_ptr_t tail_ptr;
  queue_ptr_t tail_next;

  // Engines with nothing queued
  logic btb_empty;
  logic bim_empty;
  logic sc_empty;
  logic itt_empty;

  // Retire, from the registered pending masks, every leading entry whose work was done by the
  // last clock. The head register trails the queue head by that one step, which keeps the late
  // grants and arrivals off the search, and the pending masks are cleared in the cycle of each
  // completion, so the queue head and count are those of a search in the cycle before.
  always_comb begin
    busy = '0;
    for (int a = 0; a < Arrays; a++) begin
      busy |= pend_q[a];
    end
  end

  assign tail_ptr = {tail_wrap_q, tail_q};
  assign leave_offset = first_from_head(busy, head_past_q[QueueIdxBits-1:0]);
  assign leave_count = leave_offset < tail_ptr - head_past_q ? leave_offset : tail_ptr - head_past_q;
  assign head_ptr = head_past_q + leave_count;
  assign head_q = head_ptr[QueueIdxBits-1:0];
  assign count_q = tail_ptr - head_ptr;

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

  assign commit_slot = tail_q;
  assign decode_slot = commit_slot + queue_idx_t'(commit_push);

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
  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      pend_next[a] = pend_q[a];
      if (done[a]) begin
        pend_next[a][done_idx[a]] = 1'b0;
      end
      if (commit_push && commit_need[a]) begin
        pend_next[a][commit_slot] = 1'b1;
      end
      if (a == ArrayBtb && decode_push) begin
        pend_next[a][decode_slot] = 1'b1;
      end
      if (kill[a]) begin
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

  // Advance the tail by the arrivals
  assign tail_next = tail_ptr + queue_ptr_t'(commit_push) + queue_ptr_t'(decode_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_past_q <= '0;
      tail_q      <= '0;
      tail_wrap_q <= 1'b0;
    end else begin
      head_past_q <= head_ptr;
      {tail_wrap_q, tail_q} <= tail_next;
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

  // Check the retirement against a search of the next pending masks in the same cycle
  queue_mask_t check_busy;
  queue_count_t check_offset;
  queue_count_t check_leave;
  queue_count_t count_pushed;
  queue_ptr_t check_head_q;
  logic check_valid_q;

  assign count_pushed = count_q + queue_count_t'(commit_push) + queue_count_t'(decode_push);

  always_comb begin
    check_busy = '0;
    for (int a = 0; a < Arrays; a++) begin
      check_busy |= pend_next[a];
    end
  end

  assign check_offset = first_from_head(check_busy, head_q);
  assign check_leave  = check_offset < count_pushed ? check_offset : count_pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_head_q  <= '0;
      check_valid_q <= 1'b0;
    end else begin
      check_head_q  <= head_ptr + queue_ptr_t'(check_leave);
      check_valid_q <= 1'b1;
    end
  end

  RetireMatchesSearch_A :
  assert property (@(posedge clk_i) !rst_ni || !check_valid_q || head_ptr == check_head_q);

  EmptyArraysIdle_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   empty_o |-> btb_empty && bim_empty && sc_empty && itt_empty);
`endif

endmodule
