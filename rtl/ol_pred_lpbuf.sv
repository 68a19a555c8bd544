// Loop buffer sequencer

module ol_pred_lpbuf
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      clear_i,
    input ol_flush_t flush_i,

    // Flush classes of this cycle, decoded from the requests ahead of the FTQ's flush select
    input logic flush_other_i,
    input logic flush_s3_i,

    // Retired block
    input logic    retire_valid_i,
    input ftq_id_t retire_id_i,

    // S1 replay source
    input  logic       s1_load_i,
    output logic       s1_replay_o,
    output lpbuf_blk_t s1_index_o,
    output ol_pred_t   s1_pred_o,

    // Recorded description of a replayed block in S2
    input  lpbuf_blk_t s2_index_i,
    output blk_desc_t  s2_desc_o,

    // S3 block and its loop predictor result
    input  logic           s3_valid_i,
    input  logic           s3_alive_i,
    input  logic           s3_replay_i,
    input  blk_len_t       s3_desc_len_i,
    input  ol_pred_t       s3_pred_i,
    input  logic           s3_loop_used_i,
    input  ol_loop_rsp_t   s3_loop_i,
    output logic           s3_lock_o,
    output ol_lpbuf_mark_t s3_mark_o
);

  localparam int unsigned Blocks = Cfg.lpbuf_blocks;
  localparam int unsigned BodyParcels = Cfg.lpbuf_parcels;
  localparam int unsigned BlockCountBits = $clog2(Blocks + 2);
  localparam int unsigned ParcelCountBits = $clog2(BodyParcels + 2);
  localparam loop_count_t CountMax = '1;

  typedef logic [BlockCountBits-1:0] block_count_t;
  typedef logic [ParcelCountBits-1:0] parcel_count_t;

  typedef enum logic [1:0] {
    LP_IDLE    = 2'd0,
    LP_CAPTURE = 2'd1,
    LP_LOCKED  = 2'd2
  } lp_state_t;

  function automatic loop_count_t count_up(loop_count_t count);
    return count == CountMax ? count : count + loop_count_t'(1);
  endfunction

  // Flush classes
  logic flush_s3;
  logic flush_other;

  assign flush_s3 = flush_s3_i;
  assign flush_other = flush_other_i;

  // Back-end redirect pending

  logic backend_flush;
  logic redirect_pending_q;
  ftq_id_t redirect_id_q;

  assign backend_flush = flush_i.valid && flush_i.src == SRC_BACKEND;

  // Hold off locking until the redirected block retires, because only then is its loop entry
  // retrained. A block removed whole never retires, and the block that takes its ID ends the wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_pending_q <= 1'b0;
      redirect_id_q      <= '0;
    end else if (backend_flush) begin
      redirect_pending_q <= 1'b1;
      redirect_id_q      <= flush_i.id;
    end else if (retire_valid_i && retire_id_i == redirect_id_q) begin
      redirect_pending_q <= 1'b0;
    end
  end

  // Run of the S3 block

  logic run_new_q;
  logic run_clean_q;
  pc_t run_start_q;
  block_count_t run_blocks_q;
  parcel_count_t run_parcels_q;
  pc_t prev_next_q;

  logic run_clean_before;
  pc_t run_start;
  block_count_t run_blocks;
  logic [ParcelCountBits:0] run_parcels;
  logic closing;
  logic eligible;

  // Extend the run by the S3 block
  assign run_clean_before = run_new_q || (run_clean_q && s3_pred_i.start == prev_next_q);
  assign run_start = run_new_q ? s3_pred_i.start : run_start_q;
  assign run_blocks = run_new_q ? block_count_t'(1) : run_blocks_q + block_count_t'(1);
  assign run_parcels = (run_new_q ? '0 : {1'b0, run_parcels_q}) +
      (ParcelCountBits + 1)'(s3_pred_i.len);

  // Find a closing branch kept taken by a confident loop entry
  // The entry continues the loop on taken only when its count has not reached the trip count,
  // because the loop direction is reversed on the exit iteration. The loop result arrives late, so
  // it only picks the slot. A taken loop slot is the one conditional reached when it is slot 0, or
  // slot 1 behind an empty slot 0, and S3's prediction then ends the block at that slot.
  logic [1:0] slot_closes;
  logic loop_continues;

  assign slot_closes[0] = s3_pred_i.slot[0].valid && s3_pred_i.slot[0].kind == BR_COND;
  assign slot_closes[1] = !s3_pred_i.slot[0].valid && s3_pred_i.slot[1].valid &&
      s3_pred_i.slot[1].kind == BR_COND;
  assign loop_continues = s3_loop_used_i && s3_loop_i.dir && s3_loop_i.iter != s3_loop_i.trip;
  assign closing = loop_continues && slot_closes[s3_loop_i.slot];

  // Check the loop body against each slot as the closing branch
  // A closing branch is a taken conditional slot, so the next address is that slot's target and
  // the block ends after it. Each slot is checked in parallel and the taken slot picks a result,
  // which keeps the adders and compares off the lock decision.
  logic [1:0] slot_body_start;
  logic [1:0] slot_body_fits;
  pc_t  [1:0] slot_addrs;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_addrs[s] = s3_pred_i.start + pc_t'(s3_pred_i.slot[s].pos);
      slot_body_start[s] = run_start == s3_pred_i.slot[s].target;
      slot_body_fits[s] = (run_new_q ? '0 : {1'b0, run_parcels_q}) +
          (ParcelCountBits + 1)'(s3_pred_i.slot[s].pos) +
          (ParcelCountBits + 1)'(insn_parcels(s3_pred_i.slot[s].rvc)) <=
          (ParcelCountBits + 1)'(BodyParcels);
    end
  end

  // The body runs from the target through contiguous blocks, so its span is the run length
  assign eligible = enable_i && !redirect_pending_q && closing && run_clean_before &&
      slot_body_start[s3_loop_i.slot] && run_blocks <= block_count_t'(Blocks) &&
      slot_body_fits[s3_loop_i.slot];

  // Start a new run after a flush
  // The run fields load from every S3 block, because a new run ignores them. That keeps the late
  // flush on the one new-run flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_new_q <= 1'b1;
    end else if (flush_other) begin
      run_new_q <= 1'b1;
    end else if (s3_alive_i) begin
      run_new_q <= s3_pred_i.taken;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_clean_q   <= 1'b0;
      run_start_q   <= '0;
      run_blocks_q  <= '0;
      run_parcels_q <= '0;
      prev_next_q   <= '0;
    end else if (s3_valid_i) begin
      run_clean_q <= run_clean_before && s3_pred_i.hist_cnt == 2'd0;
      run_start_q <= run_start;
      prev_next_q <= s3_pred_i.next;
      if (run_blocks <= block_count_t'(Blocks)) begin
        run_blocks_q <= run_blocks;
      end else begin
        run_blocks_q <= block_count_t'(Blocks + 1);
      end
      if (run_parcels <= (ParcelCountBits + 1)'(BodyParcels)) begin
        run_parcels_q <= parcel_count_t'(run_parcels);
      end else begin
        run_parcels_q <= parcel_count_t'(BodyParcels + 1);
      end
    end
  end

  // Sequencer

  lp_state_t state_q;
  pc_t armed_q;
  block_count_t count_q;
  lpbuf_blk_t last_q;
  lpbuf_blk_t ptr_q;
  loop_count_t iter_q;
  loop_count_t trip_q;
  logic replay_q;

  ol_pred_t rec_pred_q[Blocks];
  blk_len_t rec_len_q[Blocks];

  pc_t slot_addr;
  logic recording;
  logic stop;
  loop_count_t lock_iter;

  assign slot_addr = slot_addrs[s3_pred_i.tslot];
  assign recording = state_q == LP_CAPTURE && count_q < block_count_t'(Blocks);

  // Lock on the closing branch that armed the capture
  logic [1:0] slot_armed;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_armed[s] = sum_equals(s3_pred_i.start, pc_t'(s3_pred_i.slot[s].pos), armed_q);
    end
  end

  assign s3_lock_o = s3_valid_i && recording && eligible && slot_armed[s3_loop_i.slot];

  assign s3_mark_o = '{capture: recording, replay: 1'b0, index: lpbuf_blk_t'(count_q)};

  assign stop = !enable_i || clear_i || flush_other;
  assign lock_iter = count_up(s3_loop_i.iter);

  // Arm only on a block predicted from the arrays
  // A lock can end while replayed blocks are still in S1 to S3. The blocks behind a replayed block
  // may already have fired as replays, and a capture armed there would record them. The armed
  // address loads from every S3 block while idle, which keeps the flush off its enable.
  logic arm;

  assign arm = !stop && s3_alive_i && !s3_replay_i && eligible;

  // Step to the next recorded block, and decide whether it is replayed
  // The closing block is not replayed once its count before reaches the trip count, so that the
  // exit comes from the arrays.
  lpbuf_blk_t  ptr_next;
  loop_count_t iter_next;

  assign ptr_next  = ptr_q == last_q ? '0 : ptr_q + lpbuf_blk_t'(1);
  assign iter_next = ptr_q == last_q ? count_up(iter_q) : iter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LP_IDLE;
      armed_q  <= '0;
      count_q  <= '0;
      last_q   <= '0;
      ptr_q    <= '0;
      iter_q   <= '0;
      trip_q   <= '0;
      replay_q <= 1'b0;
    end else begin
      case (state_q)
        LP_IDLE: begin
          if (s3_valid_i) begin
            armed_q <= slot_addr;
          end
          if (arm) begin
            state_q <= LP_CAPTURE;
            count_q <= '0;
          end
        end
        LP_CAPTURE: begin
          if (stop) begin
            state_q <= LP_IDLE;
          end else if (s3_alive_i) begin
            if (!recording) begin
              state_q <= LP_IDLE;
            end else if (s3_lock_o) begin
              state_q  <= LP_LOCKED;
              last_q   <= lpbuf_blk_t'(count_q);
              ptr_q    <= '0;
              iter_q   <= lock_iter;
              trip_q   <= s3_loop_i.trip;
              replay_q <= !(count_q == '0 && lock_iter == s3_loop_i.trip);
            end else if (s3_pred_i.taken) begin
              state_q <= LP_IDLE;
            end else begin
              count_q <= count_q + block_count_t'(1);
            end
          end
        end
        LP_LOCKED: begin
          // Every flush ends the lock first, so the step takes the S1 load without the flush
          if (stop || flush_s3 || (s1_load_i && !replay_q)) begin
            state_q  <= LP_IDLE;
            replay_q <= 1'b0;
          end else if (s1_load_i) begin
            ptr_q    <= ptr_next;
            iter_q   <= iter_next;
            replay_q <= !(ptr_next == last_q && iter_next == trip_q);
          end
        end
        default: begin
          state_q  <= LP_IDLE;
          replay_q <= 1'b0;
        end
      endcase
    end
  end

  // Record each captured block with the directions of its replay
  // Every S3 block in a capture is written, because a block that does not survive comes with a
  // flush that ends the capture. This keeps the late flush off the enables of the recording.
  logic record_write;

  assign record_write = s3_valid_i && recording && enable_i && !clear_i;

  always_ff @(posedge clk_i) begin
    if (record_write) begin
      rec_pred_q[lpbuf_blk_t'(count_q)] <= s3_pred_i;
      rec_pred_q[lpbuf_blk_t'(count_q)].dir <= s3_pred_i.taken ? 2'(1 << s3_pred_i.tslot) : 2'b00;
      rec_len_q[lpbuf_blk_t'(count_q)] <= s3_desc_len_i;
    end
  end

  // Replay outputs
  assign s1_replay_o = replay_q;
  assign s1_index_o  = ptr_q;
  assign s1_pred_o   = rec_pred_q[ptr_q];
  assign s2_desc_o   = '{len: rec_len_q[s2_index_i], slot: rec_pred_q[s2_index_i].slot};

  // Unused fields
  logic unused;
  assign unused = ^{
      flush_i.cut,
      flush_i.whole,
      flush_i.next,
      flush_i.next_from_ras,
      flush_i.hist_cnt,
      flush_i.hist_bits,
      flush_i.path_push,
      flush_i.path_bits,
      flush_i.ras_op,
      flush_i.ras_push,
      flush_i.fencei,
      s3_loop_i.hit,
      s3_loop_i.idx,
      s3_loop_i.confident
  };

  // Assertions
`ifndef SYNTHESIS
  FlushClassesMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_s3 == (flush_i.valid && flush_i.src == SRC_S3) &&
      flush_other == (flush_i.valid && flush_i.src != SRC_S3));
  ReplayOnlyLocked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_q |-> state_q == LP_LOCKED);
  PointerInRecording_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == LP_LOCKED |-> ptr_q <= last_q);
  CaptureBounded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LP_CAPTURE |-> count_q <= block_count_t'(Blocks));
  // A closing slot is the taken slot of S3's prediction
  ClosingExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_i |-> closing == (s3_pred_i.taken &&
      s3_pred_i.slot[s3_pred_i.tslot].kind == BR_COND && s3_loop_used_i &&
      s3_loop_i.slot == s3_pred_i.tslot && s3_loop_i.dir && s3_loop_i.iter != s3_loop_i.trip &&
      s3_pred_i.hist_cnt == 2'd1));
  LockIsClosing_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_lock_o |-> s3_pred_i.taken && s3_pred_i.hist_cnt == 2'd1);
  // The per-slot checks give what the taken slot's prediction gives
  SlotChecksExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_i && closing |-> slot_body_start[s3_pred_i.tslot] == (run_start == s3_pred_i.next) &&
      slot_body_fits[s3_pred_i.tslot] == (run_parcels <= (ParcelCountBits + 1)'(BodyParcels)) &&
      slot_addr == s3_pred_i.start + pc_t'(s3_pred_i.slot[s3_pred_i.tslot].pos));

  ArmedCompareExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_i |-> slot_armed[s3_pred_i.tslot] == (slot_addr == armed_q));

  // The S3 override of a lock is the flush taken, and a block that does not survive ends the capture
  LockIsFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LP_CAPTURE && s3_alive_i && s3_lock_o |-> flush_s3);
  LostBlockEndsCapture_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_write && !s3_alive_i |-> flush_other);
  LockTakenAlone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LP_CAPTURE && s3_lock_o && flush_s3 && !stop |=> state_q == LP_LOCKED);
  LockedAfterFlushEnds_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LP_LOCKED && flush_i.valid |=> state_q == LP_IDLE);
  // A flush command, a reclaim or a cleared CTRL bit leaves no replay behind
  StopEndsLock_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> state_q == LP_IDLE && !replay_q);
  NoLockWhilePending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_pending_q |-> !s3_lock_o);
  NoArmByReplay_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LP_IDLE && s3_alive_i && s3_replay_i |=> state_q == LP_IDLE);
  NoArmWhilePending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == LP_IDLE && redirect_pending_q |=> state_q == LP_IDLE);
  // The pending state relies on a redirected block not retiring in its own flush cycle
  RedirectNotRetiring_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      backend_flush && retire_valid_i |-> retire_id_i != flush_i.id);
  StateKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {state_q, replay_q, s3_lock_o, redirect_pending_q}
  ));
`endif

endmodule
