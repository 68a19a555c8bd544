// Prediction pipeline S1 to S4

module ol_pred
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input  ol_enable_t enable_i,
    input  logic       hold_i,
    input  pc_t        reset_pc_i,
    input  ctx_id_t    ctx_i,
    input  logic       lpbuf_stop_i,
    output logic       idle_o,

    // Flush broadcast and override requests
    // flush_front_i is the back-end or decode flush of this cycle, formed ahead of the FTQ's flush
    // select so that the S3 block's survival does not wait for the S3 and S4 decisions.
    input  ol_flush_t flush_i,
    input  logic      flush_front_i,
    input  pc_t       ras_restore_pc_i,
    output ol_flush_t ovr_s3_o,
    output ol_flush_t ovr_s4_o,

    // Retired block
    input logic    retire_valid_i,
    input ftq_id_t retire_id_i,

    // Micro-BTB
    output logic              ubtb_lookup_valid_o,
    output pc_t               ubtb_lookup_pc_o,
    input  logic              ubtb_lookup_hit_i,
    input  ubtb_idx_t         ubtb_lookup_idx_i,
    input  ubtb_entry_t       ubtb_lookup_entry_i,
    input  logic              ubtb_lookup_stale_i,
    output logic              ubtb_s3_valid_o,
    output pc_t               ubtb_s3_pc_o,
    output ctx_id_t           ubtb_s3_ctx_o,
    output logic              ubtb_s3_btb_hit_o,
    output btb_set_t          ubtb_s3_set_o,
    output btb_way_t          ubtb_s3_way_o,
    output blk_desc_t         ubtb_s3_desc_o,
    output logic        [1:0] ubtb_s3_dir_o,

    // BTB
    output logic        btb_rd_valid_o,
    output logic        btb_rd_filtered_o,
    output btb_way_t    btb_rd_way_o,
    output pc_t         btb_rd_pc_o,
    output ctx_id_t     btb_rd_ctx_o,
    input  ol_btb_rsp_t btb_rsp_i,
    input  logic        btb_way_hold_i,
    input  logic        btb_wr_valid_i,
    input  btb_set_t    btb_wr_set_i,
    input  logic        btb_region_write_i,
    output logic        btb_touch_valid_o,
    output btb_set_t    btb_touch_set_o,
    output btb_way_t    btb_touch_way_o,

    // Direction predictor
    output logic        dir_rd_valid_o,
    output logic        dir_rd_filtered_o,
    output pc_t         dir_rd_pc_o,
    input  ol_dir_rsp_t dir_rsp_i,

    // Loop predictor
    output logic         loop_rd_valid_o,
    output pc_t          loop_rd_pc_o,
    input  ol_loop_rsp_t loop_rsp_i,
    output logic         loop_s3_valid_o,
    output ftq_id_t      loop_s3_id_o,
    output ol_pred_t     loop_s3_pred_o,

    // Corrector
    output logic     sc_rd_valid_o,
    output logic     sc_rd_filtered_o,
    output pc_t      sc_rd_pc_o,
    input  sc_line_t sc_rdata_i,
    input  sc_thr_t  sc_thr_i,

    // Indirect tables
    output logic        itt_rd_valid_o,
    output logic        itt_rd_filtered_o,
    output pc_t         itt_rd_pc_o,
    output ol_ckpt_t    itt_rd_ckpt_o,
    output ctx_id_t     itt_rd_ctx_o,
    input  ol_itt_rsp_t itt_rsp_i,

    // Return stack
    input  pc_t      ras_top_i,
    input  ras_ptr_t ras_top_ptr_i,
    input  pc_t      ras_top_value_i,
    input  ctx_id_t  ras_top_ctx_i,
    input  pc_t      ras_below_i,
    input  pc_t      ras_deep_i,
    output logic     ras_s3_valid_o,
    output ftq_id_t  ras_s3_id_o,
    output ras_op_t  ras_s3_op_o,
    output pc_t      ras_s3_push_o,

    // History
    input  ol_ckpt_t       hist_cur_i,
    output logic           hist_push_valid_o,
    output ftq_id_t        hist_push_id_o,
    output logic     [1:0] hist_push_cnt_o,
    output logic     [1:0] hist_push_bits_o,
    output logic           hist_path_push_o,
    output logic     [1:0] hist_path_bits_o,
    output ol_ckpt_t       hist_stage_ckpt_o,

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

    // Loop buffer marks of the S1 and S3 blocks
    output ol_lpbuf_mark_t ftq_alloc_mark_o,
    output ol_lpbuf_mark_t ftq_s3_mark_o,

    // Trace
    output logic           trace_s1_valid_o,
    output logic           trace_s1_replay_o,
    output ftq_id_t        trace_s1_id_o,
    output pc_t            trace_s1_pc_o,
    output logic           trace_s1_ubtb_hit_o,
    output pc_t            trace_s1_next_o,
    output logic     [1:0] trace_s1_hist_cnt_o,
    output logic     [1:0] trace_s1_hist_bits_o,
    output logic           trace_s2_way_hold_o,
    output ras_ptr_t       trace_final_ras_ptr_o,
    output pc_t            trace_final_ras_top_o
);

  // Sequential block for a lookup miss
  localparam blk_len_t FullLen = blk_len_t'(Cfg.block_parcels);
  localparam blk_desc_t MissDesc = '{len: FullLen, slot: '0};

  // Flush classes
  logic flush_front;
  logic flush_s4;
  logic flush_s3;

  assign flush_front = flush_front_i;
  assign flush_s4 = flush_i.valid && flush_i.src == SRC_S4;
  assign flush_s3 = flush_i.valid && flush_i.src == SRC_S3;

  // Decode the flush for this unit
  // The broadcast comes back late from the FTQ's flush select, which takes the front flush, then
  // the S4 request, then the S3 request. The stage, sequencer and start registers and the S1
  // launches therefore take the same decision from those three terms.
  logic flush_other;
  logic flush_valid;

  assign flush_other = flush_front || ovr_s4_o.valid;
  assign flush_valid = flush_other || ovr_s3_o.valid;

  // S1 stage

  logic boot_q;
  logic restart_wait_q;
  logic restart_ras_q;
  pc_t s1_pc_q;
  logic ubtb_use;
  logic s1_hit;
  logic s1_load;
  logic s1_fire;
  ol_pred_t s1_hit_pred;
  ol_pred_t s1_miss_pred;
  ol_pred_t s1_pred;
  logic s1_replay;
  lpbuf_blk_t s1_replay_index;
  ol_pred_t s1_replay_pred;
  pc_t s1_ras_top;

  assign ubtb_use = enable_i.ubtb && enable_i.btb;

  // Fire condition, kept off the lookup path
  // A way miss in S2 holds S1, which puts the S2 tag compare on this path. The S2, start and
  // sequencer registers load without the flush term, and every S1 launch takes the flush decoded
  // above, because the broadcast arrives late from the FTQ.
  assign s1_load = !boot_q && !hold_i && ftq_alloc_ready_i && !restart_wait_q && !btb_way_hold_i;
  assign s1_fire = s1_load && !flush_valid;

  // Predict from the loop buffer recording, the micro-BTB entry or sequentially
  // A replayed block makes no lookup, so the hit output is ignored for it.
  assign s1_hit = ubtb_use && ubtb_lookup_hit_i && !s1_replay;
  assign s1_hit_pred = predict_block(
      s1_pc_q,
      ubtb_lookup_entry_i.desc,
      {
        ubtb_lookup_entry_i.ctr[1][1], ubtb_lookup_entry_i.ctr[0][1]
      },
      s1_ras_top
  );
  assign s1_miss_pred = predict_block(s1_pc_q, MissDesc, 2'b00, s1_ras_top);
  assign s1_pred = s1_replay ? s1_replay_pred : s1_hit ? s1_hit_pred : s1_miss_pred;

  // Mark the reads that a micro-BTB hit makes useless
  // The micro-BTB holds only copies of BTB ways, so a hit stands in for the BTB read, and a copy
  // with no conditional slot needs no direction. A hit that a training write of this cycle may
  // change reads the arrays as a miss would, because the read sees that write. CTRL.FILTER takes
  // no part here. Each array lets training go ahead of a filtered read, so that both settings
  // train alike, and makes the read only while the bit is clear and its macros are free.
  logic s1_filtered;
  logic s1_skip_dir;
  logic s1_copy_cond;

  always_comb begin
    s1_copy_cond = 1'b0;
    for (int s = 0; s < 2; s++) begin
      s1_copy_cond = s1_copy_cond || (ubtb_lookup_entry_i.desc.slot[s].valid &&
          ubtb_lookup_entry_i.desc.slot[s].kind == BR_COND);
    end
  end

  assign s1_filtered = s1_hit && !ubtb_lookup_stale_i;
  assign s1_skip_dir = s1_filtered && !s1_copy_cond;

  // Track reset and the restart gap after a decode flush
  // A back-end flush needs no gap, because its checkpoint was read a cycle ahead of the broadcast.
  logic flush_decode;

  assign flush_decode = flush_i.valid && flush_i.src == SRC_DECODE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q         <= 1'b1;
      restart_wait_q <= 1'b0;
      restart_ras_q  <= 1'b0;
    end else begin
      boot_q         <= 1'b0;
      restart_wait_q <= flush_decode;
      restart_ras_q  <= flush_decode && flush_i.next_from_ras;
    end
  end

  // Select the next start
  // The start register has no reset. It loads reset_pc_i in every cycle of reset and in the first
  // cycle after it, which keeps a non-constant value off the asynchronous reset.
  always_ff @(posedge clk_i) begin
    if (flush_valid) begin
      s1_pc_q <= flush_i.next;
    end else if (boot_q) begin
      s1_pc_q <= reset_pc_i;
    end else if (restart_ras_q) begin
      s1_pc_q <= ras_restore_pc_i;
    end else if (s1_load) begin
      s1_pc_q <= s1_pred.next;
    end
  end

  // Launch lookups and allocate the block
  // A replayed block reads none of the arrays.
  assign ubtb_lookup_valid_o = s1_fire && ubtb_use && !s1_replay;
  assign ubtb_lookup_pc_o = s1_pc_q;

  assign btb_rd_valid_o = s1_fire && enable_i.btb && !s1_replay;
  assign btb_rd_filtered_o = s1_filtered;
  assign btb_rd_way_o = ubtb_lookup_entry_i.way;
  assign btb_rd_pc_o = s1_pc_q;
  assign btb_rd_ctx_o = ctx_i;

  assign dir_rd_valid_o = s1_fire && enable_i.tage && !s1_replay;
  assign dir_rd_filtered_o = s1_skip_dir;
  assign dir_rd_pc_o = s1_pc_q;

  assign hist_push_valid_o = s1_fire;
  assign hist_push_id_o = ftq_alloc_id_i;
  assign hist_push_cnt_o = s1_pred.hist_cnt;
  assign hist_push_bits_o = s1_pred.hist_bits;
  assign hist_path_push_o = s1_pred.path_push;
  assign hist_path_bits_o = s1_pred.path_bits;

  assign ftq_alloc_valid_o = s1_fire;
  assign ftq_alloc_pred_o = s1_pred;
  assign ftq_alloc_mark_o = '{capture: 1'b0, replay: s1_replay, index: s1_replay_index};

  assign trace_s1_valid_o = s1_fire;
  assign trace_s1_id_o = ftq_alloc_id_i;
  assign trace_s1_pc_o = s1_pc_q;
  assign trace_s1_ubtb_hit_o = s1_hit;
  assign trace_s1_replay_o = s1_fire && s1_replay;
  assign trace_s1_next_o = s1_pred.next;
  assign trace_s1_hist_cnt_o = s1_pred.hist_cnt;
  assign trace_s1_hist_bits_o = s1_pred.hist_bits;

  // S2 stage

  logic s2_valid;
  ftq_id_t s2_id;
  ol_s1_ras_t s2_ras;
  ol_s2_stage_t s2_d;

  // Capture the block at S1
  always_comb begin
    s2_d.id           = ftq_alloc_id_i;
    s2_d.start        = s1_pc_q;
    s2_d.ctx          = ctx_i;
    s2_d.s1.next      = s1_pred.next;
    s2_d.s1.hist_cnt  = s1_pred.hist_cnt;
    s2_d.s1.hist_bits = s1_pred.hist_bits;
    s2_d.s1.path_push = s1_pred.path_push;
    s2_d.s1.path_bits = s1_pred.path_bits;
    s2_d.s1_ras.op    = s1_pred.ras_op;
    s2_d.s1_ras.push  = s1_pred.ras_push;
    s2_d.ubtb_hit     = s1_hit;
    s2_d.ubtb_idx     = s1_replay ? '0 : ubtb_lookup_idx_i;
    s2_d.btb_read     = enable_i.btb && !s1_filtered && !s1_replay;
    s2_d.dir_read     = enable_i.tage && !s1_skip_dir && !s1_replay;
    s2_d.dir_filtered = enable_i.tage && s1_skip_dir;
    s2_d.filtered     = s1_filtered;
    s2_d.ubtb_set     = ubtb_lookup_entry_i.set;
    s2_d.ubtb_way     = ubtb_lookup_entry_i.way;
    s2_d.ubtb_desc    = ubtb_lookup_entry_i.desc;
    s2_d.replay       = s1_replay;
    s2_d.replay_index = s1_replay_index;
    s2_d.ckpt         = hist_cur_i;
  end

  logic s3_valid_q;
  ol_s3_stage_t s3_q;
  logic s3_fall_same;
  logic [1:0] s3_target_same;
  lpbuf_blk_t s2_replay_index;
  blk_desc_t s2_replay_desc;

  ol_pred_s2 #(
      .Cfg(Cfg)
  ) u_s2 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .flush_valid_i     (flush_valid),
      .s1_load_i         (s1_load),
      .s1_block_i        (s2_d),
      .btb_rsp_i         (btb_rsp_i),
      .btb_way_hold_i    (btb_way_hold_i),
      .dir_rsp_i         (dir_rsp_i),
      .replay_index_o    (s2_replay_index),
      .replay_desc_i     (s2_replay_desc),
      .btb_wr_valid_i    (btb_wr_valid_i),
      .btb_wr_set_i      (btb_wr_set_i),
      .btb_region_write_i(btb_region_write_i),
      .btb_touch_valid_o (btb_touch_valid_o),
      .btb_touch_set_o   (btb_touch_set_o),
      .btb_touch_way_o   (btb_touch_way_o),
      .loop_rd_valid_o   (loop_rd_valid_o),
      .loop_rd_pc_o      (loop_rd_pc_o),
      .sc_rd_valid_o     (sc_rd_valid_o),
      .sc_rd_filtered_o  (sc_rd_filtered_o),
      .sc_rd_pc_o        (sc_rd_pc_o),
      .itt_rd_valid_o    (itt_rd_valid_o),
      .itt_rd_filtered_o (itt_rd_filtered_o),
      .itt_rd_pc_o       (itt_rd_pc_o),
      .itt_rd_ckpt_o     (itt_rd_ckpt_o),
      .itt_rd_ctx_o      (itt_rd_ctx_o),
      .valid_o           (s2_valid),
      .id_o              (s2_id),
      .ras_o             (s2_ras),
      .way_hold_o        (trace_s2_way_hold_o),
      .s3_valid_o        (s3_valid_q),
      .s3_o              (s3_q),
      .s3_fall_same_o    (s3_fall_same),
      .s3_target_same_o  (s3_target_same)
  );

  // Read the stack as the S1 operations of the blocks in S2 and S3 leave it
  // Each of those blocks applies its operation only at its own S3. The pick is formed from
  // registers, so the stack values from ol_ras pass only the last mux on the S1 loop. A block in S2
  // or S3 was predicted under the current context ID, so its push is read as it is.
  typedef struct packed {
    logic s2_push;
    logic s3_push;
    logic top;
    logic below;
    logic deep;
  } s1_ras_pick_t;

  ras_op_t s2_ras_op;
  ras_op_t s3_ras_op;
  s1_ras_pick_t s1_ras_pick;

  assign s2_ras_op = enable_i.ras && s2_valid ? s2_ras.op : RAS_NONE;
  assign s3_ras_op = enable_i.ras && s3_valid_q ? s3_q.s1_ras.op : RAS_NONE;

  always_comb begin
    s1_ras_pick = '0;
    case (s2_ras_op)
      RAS_PUSH, RAS_POPPUSH: begin
        s1_ras_pick.s2_push = 1'b1;
      end
      RAS_POP: begin
        s1_ras_pick.top   = s3_ras_op == RAS_PUSH;
        s1_ras_pick.below = s3_ras_op == RAS_NONE || s3_ras_op == RAS_POPPUSH;
        s1_ras_pick.deep  = s3_ras_op == RAS_POP;
      end
      default: begin
        s1_ras_pick.s3_push = s3_ras_op == RAS_PUSH || s3_ras_op == RAS_POPPUSH;
        s1_ras_pick.top     = s3_ras_op == RAS_NONE;
        s1_ras_pick.below   = s3_ras_op == RAS_POP;
      end
    endcase
  end

  assign s1_ras_top = (s1_ras_pick.s2_push ? s2_ras.push : '0) |
      (s1_ras_pick.s3_push ? s3_q.s1_ras.push : '0) |
      (s1_ras_pick.top ? ras_top_i : '0) |
      (s1_ras_pick.below ? ras_below_i : '0) |
      (s1_ras_pick.deep ? ras_deep_i : '0);

  // S3 stage

  logic s3_alive;
  logic s3_differs;
  logic s3_lock;
  ol_lpbuf_mark_t s3_mark;
  ol_pred_t s3_pred;

  // Use the loop match on a conditional slot of the description
  ol_loop_rsp_t loop_rsp;
  logic loop_match;
  logic loop_used;
  logic [1:0] s3_cond;
  logic [1:0] s3_dir;

  assign loop_rsp = s3_q.loop_read ? loop_rsp_i : '0;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      s3_cond[s] = s3_q.desc.slot[s].valid && s3_q.desc.slot[s].kind == BR_COND;
    end
  end

  assign loop_match = loop_rsp.hit && s3_cond[loop_rsp.slot];
  assign loop_used  = loop_match && loop_rsp.confident;

  always_comb begin
    s3_dir = s3_q.tage_dir;
    if (loop_used) begin
      s3_dir[loop_rsp.slot] = loop_rsp.dir;
    end
  end

  // Predict every way the block can end
  // The loop result comes from another unit late in the cycle, so each ending (fall-through, slot
  // 1 taken, slot 0 taken) is formed from the stage registers, and the direction pair that the
  // loop result gives only picks one of four prepared predictions at the end. A return takes the
  // stack top checked against the block's own context ID, which equals the current one.
  localparam logic [1:0] EndDirs[3] = '{2'b00, 2'b10, 2'b01};

  pc_t s3_ras_top;
  ol_pred_t [2:0] end_pred;
  logic [2:0] end_return;
  logic [2:0] end_static_differs;

  assign s3_ras_top = ras_top_ctx_i == s3_q.ctx ? ras_top_value_i : '0;

  always_comb begin
    logic same;
    for (int e = 0; e < 3; e++) begin
      end_pred[e] = predict_block(s3_q.start, s3_q.desc, EndDirs[e], s3_ras_top);
      end_return[e] = end_pred[e].taken && is_ret(s3_q.desc.slot[end_pred[e].tslot].kind);
      same = end_pred[e].taken ? s3_target_same[end_pred[e].tslot] : s3_fall_same;
      end_static_differs[e] = (!end_return[e] && !same) ||
          end_pred[e].hist_cnt != s3_q.s1.hist_cnt ||
          end_pred[e].hist_bits != s3_q.s1.hist_bits ||
          end_pred[e].path_push != s3_q.s1.path_push ||
          end_pred[e].path_bits != s3_q.s1.path_bits;
    end
  end

  // Prepare the result of each direction pair
  ol_pred_t [3:0] pair_pred;
  logic [3:0] pair_return;
  logic [3:0] pair_static_differs;

  always_comb begin
    logic [1:0] slot_taken;
    logic [1:0] pick;
    for (int d = 0; d < 4; d++) begin
      for (int s = 0; s < 2; s++) begin
        slot_taken[s] = s3_q.desc.slot[s].valid && (s3_q.desc.slot[s].kind != BR_COND || d[s]);
      end
      pick = slot_taken[0] ? 2'd2 : slot_taken[1] ? 2'd1 : 2'd0;
      pair_pred[d] = end_pred[pick];
      pair_pred[d].dir = 2'(d);
      pair_return[d] = end_return[pick];
      pair_static_differs[d] = end_static_differs[pick];
    end
  end

  // Prepare the candidate of each loop result
  // The kept candidate has the TAGE directions. The candidate of a loop result ({slot, dir})
  // gives that direction to that slot, or keeps the TAGE directions where the slot is not
  // conditional, because the loop entry is then not used.
  ol_pred_t keep_pred;
  logic keep_return;
  logic keep_static_differs;
  ol_pred_t [3:0] loop_pred;
  logic [3:0] loop_return;
  logic [3:0] loop_static_differs;

  assign keep_pred = pair_pred[s3_q.tage_dir];
  assign keep_return = pair_return[s3_q.tage_dir];
  assign keep_static_differs = pair_static_differs[s3_q.tage_dir];

  always_comb begin
    logic [1:0] pair;
    for (int c = 0; c < 4; c++) begin
      pair = c[1] ? {c[0], s3_q.tage_dir[0]} : {s3_q.tage_dir[1], c[0]};
      if (s3_cond[c[1]]) begin
        loop_pred[c] = pair_pred[pair];
        loop_return[c] = pair_return[pair];
        loop_static_differs[c] = pair_static_differs[pair];
      end else begin
        loop_pred[c] = keep_pred;
        loop_return[c] = keep_return;
        loop_static_differs[c] = keep_static_differs;
      end
    end
  end

  // Pick by the loop result
  // The slot and direction pick a loop candidate, and a confident hit is the last select. The
  // start and slots are taken from the registers.
  logic loop_confident;
  logic [1:0] loop_pick;
  logic s3_pair_return;
  logic s3_pair_static_differs;

  assign loop_confident = s3_q.loop_read && loop_rsp_i.hit && loop_rsp_i.confident;
  assign loop_pick = {loop_rsp_i.slot, loop_rsp_i.dir};

  always_comb begin
    s3_pred = loop_confident ? loop_pred[loop_pick] : keep_pred;
    s3_pred.start = s3_q.start;
    s3_pred.slot = s3_q.desc.slot;
    s3_pair_return = loop_confident ? loop_return[loop_pick] : keep_return;
    s3_pair_static_differs = loop_confident ? loop_static_differs[loop_pick] : keep_static_differs;
  end

  // Form the corrector sum of each low-confidence slot
  // The sum 2c + 1 is odd, so its magnitude is the counter's one's complement magnitude, doubled
  // plus one, and needs no adder.
  logic [1:0] sc_used;
  logic [1:0] sc_dir;
  sc_thr_t [1:0] sc_mag;

  always_comb begin
    logic [ScFieldBits-1:0] field;
    for (int s = 0; s < 2; s++) begin
      field = sc_rdata_i[{s[0], s3_q.tage_dir[s]}];
      sc_used[s] = s3_q.sc_read && s3_cond[s] && s3_q.low_conf[s] &&
          !(loop_used && loop_rsp.slot == 1'(s));
      sc_dir[s] = sc_used[s] && !field[ScFieldBits-1];
      sc_mag[s] = {field[ScThrBits-2:0] ^ {(ScThrBits - 1) {field[ScFieldBits-1]}}, 1'b1};
    end
  end

  // Compare the return-stack top with S1's next address
  // The fall-through and target compares were made in S2, and the top is compared here in
  // parallel with the direction logic. A top pushed under another context ID reads as zero, and
  // its context check is the last select, because the top that ol_ras shows waits for that check.
  logic s3_ras_value_same;
  logic s3_next_zero;
  logic s3_ras_same;

  assign s3_ras_value_same = ras_top_value_i == s3_q.s1.next;
  assign s3_next_zero = s3_q.s1.next == '0;
  assign s3_ras_same = ras_top_ctx_i == s3_q.ctx ? s3_ras_value_same : s3_next_zero;

  // Compare with S1
  assign s3_differs = s3_pair_static_differs || (s3_pair_return && !s3_ras_same);

  // Request the override
  // It does not look at flush_i, because ol_ftq builds flush_i from it in the same cycle. The
  // block itself stays (whole clear) and the flush carries its S3 return-stack operation.
  always_comb begin
    ovr_s3_o               = '0;
    ovr_s3_o.valid         = s3_valid_q && (s3_differs || s3_lock);
    ovr_s3_o.src           = SRC_S3;
    ovr_s3_o.id            = s3_q.id;
    ovr_s3_o.cut           = s3_pred.len;
    ovr_s3_o.whole         = 1'b0;
    ovr_s3_o.next          = s3_pred.next;
    ovr_s3_o.next_from_ras = 1'b0;
    ovr_s3_o.hist_cnt      = s3_pred.hist_cnt;
    ovr_s3_o.hist_bits     = s3_pred.hist_bits;
    ovr_s3_o.path_push     = s3_pred.path_push;
    ovr_s3_o.path_bits     = s3_pred.path_bits;
    ovr_s3_o.ras_op        = s3_pred.ras_op;
    ovr_s3_o.ras_push      = s3_pred.ras_push;
    ovr_s3_o.fencei        = 1'b0;
  end

  // Block survives unless an older source flushes this cycle
  // The S4 request is used directly, because only a back-end or decode flush outranks it.
  assign s3_alive = s3_valid_q && !flush_front && !ovr_s4_o.valid;

  // Present every S3 block so that each has a return-stack and loop record
  assign ras_s3_valid_o = s3_alive;
  assign ras_s3_id_o = s3_q.id;
  assign ras_s3_op_o = s3_pred.ras_op;
  assign ras_s3_push_o = s3_pred.ras_push;

  assign loop_s3_valid_o = s3_alive;
  assign loop_s3_id_o = s3_q.id;
  assign loop_s3_pred_o = s3_pred;

  // Fill or invalidate the micro-BTB
  // A BTB write seen since S1 may have left the block's copy stale, so the block neither fills nor
  // invalidates.
  assign ubtb_s3_valid_o = s3_alive && ubtb_use && !s3_q.btb_written && !s3_q.replay;
  assign ubtb_s3_pc_o = s3_q.start;
  assign ubtb_s3_ctx_o = s3_q.ctx;
  assign ubtb_s3_btb_hit_o = s3_q.btb_hit;
  assign ubtb_s3_set_o = s3_q.btb_set;
  assign ubtb_s3_way_o = s3_q.btb_way;
  assign ubtb_s3_desc_o = s3_q.desc;
  assign ubtb_s3_dir_o = s3_dir;

  // Write the FTQ entry
  assign ftq_s3_valid_o = s3_alive;
  assign ftq_s3_id_o = s3_q.id;
  assign ftq_s3_pred_o = s3_pred;
  assign ftq_s3_mark_o = s3_mark;

  // Collect the metadata known at S3
  ol_meta_t s3_meta;
  ol_itt_rsp_t itt_rsp;

  assign itt_rsp = s3_q.itt_read ? itt_rsp_i : '0;

  always_comb begin
    s3_meta           = '0;
    s3_meta.ubtb_hit  = s3_q.ubtb_hit;
    s3_meta.ubtb_idx  = s3_q.ubtb_idx;
    s3_meta.btb_hit   = s3_q.btb_hit;
    s3_meta.btb_way   = s3_q.btb_way;
    s3_meta.bim_pred  = s3_q.bim_pred;
    s3_meta.bim_hyst  = s3_q.bim_hyst;
    s3_meta.tage_read = s3_q.dir_read;
    s3_meta.tage      = s3_q.tage;
    s3_meta.tage_dir  = s3_q.tage_dir;
    if (loop_match) begin
      s3_meta.loop.hit  = 1'b1;
      s3_meta.loop.idx  = loop_rsp.idx;
      s3_meta.loop.slot = loop_rsp.slot;
      s3_meta.loop.used = loop_used;
      s3_meta.loop.iter = loop_rsp.iter;
    end
    if (s3_q.sc_read) begin
      s3_meta.sc.read   = 1'b1;
      s3_meta.sc.row    = sc_row_of(s3_q.start);
      s3_meta.sc.used   = sc_used;
      s3_meta.sc.sc_dir = sc_dir;
    end
    s3_meta.itt.read = itt_rsp.meta.read;
    s3_meta.itt.row  = itt_rsp.meta.row;
    s3_meta.itt.tag  = itt_rsp.meta.tag;
    s3_meta.itt.hit  = itt_rsp.meta.hit;
    s3_meta.itt.u    = itt_rsp.meta.u;
  end

  // Loop buffer sequencer
  ol_pred_lpbuf #(
      .Cfg(Cfg)
  ) u_lpbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i.lpbuf),
      .clear_i       (lpbuf_stop_i),
      .flush_i       (flush_i),
      .flush_other_i (flush_other),
      .flush_s3_i    (ovr_s3_o.valid && !flush_other),
      .retire_valid_i(retire_valid_i),
      .retire_id_i   (retire_id_i),
      .s1_load_i     (s1_load),
      .s1_replay_o   (s1_replay),
      .s1_index_o    (s1_replay_index),
      .s1_pred_o     (s1_replay_pred),
      .s2_index_i    (s2_replay_index),
      .s2_desc_o     (s2_replay_desc),
      .s3_valid_i    (s3_valid_q),
      .s3_alive_i    (s3_alive),
      .s3_replay_i   (s3_q.replay),
      .s3_desc_len_i (s3_q.desc.len),
      .s3_pred_i     (s3_pred),
      .s3_loop_used_i(loop_used),
      .s3_loop_i     (loop_rsp),
      .s3_lock_o     (s3_lock),
      .s3_mark_o     (s3_mark)
  );

  // S4 stage

  logic s4_valid;
  ftq_id_t s4_id;
  ol_ckpt_t s4_ckpt;

  ol_pred_s4 #(
      .Cfg(Cfg)
  ) u_s4 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_front_i  (flush_front),
      .s3_load_i      (s3_valid_q),
      .s3_valid_i     (s3_alive),
      .s3_id_i        (s3_q.id),
      .s3_pred_i      (s3_pred),
      .s3_desc_len_i  (s3_q.desc.len),
      .s3_sc_used_i   (sc_used),
      .s3_sc_dir_i    (sc_dir),
      .s3_sc_mag_i    (sc_mag),
      .s3_itt_hit_i   (itt_rsp.hit),
      .s3_itt_target_i(itt_rsp.target),
      .s3_meta_i      (s3_meta),
      .s3_ckpt_i      (s3_q.ckpt),
      .s3_ras_ptr_i   (ras_top_ptr_i),
      .s3_ras_top_i   (ras_top_i),
      .sc_thr_i       (sc_thr_i),
      .valid_o        (s4_valid),
      .id_o           (s4_id),
      .ckpt_o         (s4_ckpt),
      .ovr_o          (ovr_s4_o),
      .final_valid_o  (ftq_final_valid_o),
      .final_id_o     (ftq_final_id_o),
      .final_pred_o   (ftq_final_pred_o),
      .final_meta_o   (ftq_final_meta_o),
      .final_ras_ptr_o(trace_final_ras_ptr_o),
      .final_ras_top_o(trace_final_ras_top_o)
  );

  // Restore history from the overriding stage
  // The S4 request picks the checkpoint instead of the flush source, which comes back late from
  // the FTQ. The two agree whenever an override is the flush taken.
  assign hist_stage_ckpt_o = ovr_s4_o.valid ? s4_ckpt : s3_q.ckpt;

  // Report an empty pipeline
  assign idle_o = !s2_valid && !s3_valid_q && !s4_valid;

  // Unused fields
  // The micro-BTB key, and the history bits of a flush, are consumed by other units.
  logic unused;
  assign unused = ^{
      ubtb_lookup_entry_i.start,
      ubtb_lookup_entry_i.ctx,
      ubtb_lookup_entry_i.ctr[1][0],
      ubtb_lookup_entry_i.ctr[0][0],
      flush_i.id,
      flush_i.cut,
      flush_i.whole,
      flush_i.hist_cnt,
      flush_i.hist_bits,
      flush_i.path_push,
      flush_i.path_bits,
      flush_i.ras_op,
      flush_i.ras_push,
      flush_i.fencei,
      flush_s3,
      flush_s4,
      enable_i.waypred,
      enable_i.filter,
      enable_i.loop,
      enable_i.sc,
      enable_i.ittage
  };

  // Assertions

`ifndef SYNTHESIS
  logic youngest_valid;
  ftq_id_t youngest_id;

  // Find the youngest block in S2 to S4
  always_comb begin
    youngest_valid = 1'b1;
    youngest_id    = s4_id;
    if (s2_valid) begin
      youngest_id = s2_id;
    end else if (s3_valid_q) begin
      youngest_id = s3_q.id;
    end else if (!s4_valid) begin
      youngest_valid = 1'b0;
    end
  end

  // S1 allocation
  AllocNeedsFreeEntry_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ftq_alloc_valid_o |-> ftq_alloc_ready_i);

  AllocNotHeldOrFlushed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_alloc_valid_o |-> !hold_i && !flush_i.valid);

  AllocAfterDecodeFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_decode |=> !ftq_alloc_valid_o);

  AllocInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_alloc_valid_o && youngest_valid |-> ftq_alloc_id_i == youngest_id + ftq_id_t'(1));

  // Stage order
  StageOrderS2S3_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && s3_valid_q |-> s2_id == s3_q.id + ftq_id_t'(1));

  StageOrderS3S4_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s4_valid |-> s3_q.id == s4_id + ftq_id_t'(1));

  StageOrderS2S4_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid && !s3_valid_q && s4_valid |-> s2_id == s4_id + ftq_id_t'(1));

  // Early flush decisions
  FlushSources_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i.valid == (flush_front_i || ovr_s4_o.valid || ovr_s3_o.valid));

  StageCheckpointMatches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_s3 || flush_s4 |-> hist_stage_ckpt_o == (flush_s4 ? s4_ckpt : s3_q.ckpt));

  FrontFlushMatches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_front_i == (flush_i.valid && (flush_i.src == SRC_BACKEND || flush_i.src == SRC_DECODE)));

  // S1 return-stack top
  S1RasPickOne_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(s1_ras_pick));

  S1RasPendingContext_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> s3_q.ctx == ctx_i);

  RasCompareExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> s3_ras_same == (ras_top_i == s3_q.s1.next));

  RasTopVisible_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> s3_ras_top == ras_top_i);

  // The picked ending equals one prediction with the final directions
  ol_pred_t s3_direct_pred;
  logic s3_full_differs;

  assign s3_direct_pred = predict_block(s3_q.start, s3_q.desc, s3_dir, ras_top_i);
  assign s3_full_differs = s3_direct_pred.next != s3_q.s1.next ||
      s3_direct_pred.hist_cnt != s3_q.s1.hist_cnt || s3_direct_pred.hist_bits != s3_q.s1.hist_bits ||
      s3_direct_pred.path_push != s3_q.s1.path_push || s3_direct_pred.path_bits != s3_q.s1.path_bits;

  S3PickedEndingExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> s3_pred == s3_direct_pred);

  S3EarlyDiffersExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q |-> s3_differs == s3_full_differs);

  S3AliveMatches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_alive == (s3_valid_q && !(flush_i.valid && flush_i.src != SRC_S3)));

  // Stage valid bits after each flush class
  FrontFlushEmpties_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_front |=> !s2_valid && !s3_valid_q && !s4_valid);

  S4FlushKeepsS4_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_s4 |=> !s2_valid && !s3_valid_q && !s4_valid);

  S3FlushKeepsS3_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_s3 |=> !s2_valid && !s3_valid_q && s4_valid);

  // Overrides name a live block and match the flush taken
  OverrideS3Live_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovr_s3_o.valid |-> s3_valid_q);

  FlushS3IsOwn_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_s3 |-> ovr_s3_o.valid && flush_i.id == s3_q.id);

  FlushS4IsOwn_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_s4 |-> ovr_s4_o.valid && flush_i.id == s4_id);

  FlushRasOnlyFront_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i.valid && flush_i.next_from_ras |-> flush_front);

  // S1 reads are offered whatever the filter decides
  FilteredBtbOffered_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      btb_rd_valid_o == (s1_fire && enable_i.btb && !s1_replay));

  FilteredDirectionOffered_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dir_rd_valid_o == (s1_fire && enable_i.tage && !s1_replay));

  FilteredBtbIsHit_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      btb_rd_valid_o && btb_rd_filtered_o |-> ubtb_lookup_hit_i && !ubtb_lookup_stale_i);

  FilteredDirectionNoCondition_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dir_rd_valid_o && dir_rd_filtered_o |-> btb_rd_filtered_o && !s1_copy_cond);

  // Filtered reads leave no trace in the metadata
  FilteredDirectionNoMeta_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_q.dir_read |-> !s3_meta.tage_read && s3_meta.tage == '0 &&
      s3_meta.bim_pred == '0 && s3_meta.bim_hyst == '0 && s3_meta.sc == '0);

  FilteredIndirectNoMeta_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && !s3_q.itt_read |-> s3_meta.itt == '0);

  WayHoldStopsS1_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      btb_way_hold_i |-> !ftq_alloc_valid_o && !ubtb_lookup_valid_o && !btb_rd_valid_o &&
      !dir_rd_valid_o);

  FilteredFillNeedsFreshCopy_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ubtb_s3_valid_o |-> !s3_q.btb_written);

  // Loop and corrector use at S3
  LoopUseOnConditional_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && loop_used |-> s3_cond[loop_rsp.slot] && s3_q.loop_read);

  CorrectorNotWithLoop_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && loop_used |-> !sc_used[loop_rsp.slot]);

  // Control outputs known
  ControlKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        ftq_alloc_valid_o,
        ftq_s3_valid_o,
        ftq_final_valid_o,
        ovr_s3_o.valid,
        ras_s3_valid_o,
        ubtb_s3_valid_o,
        btb_rd_valid_o,
        dir_rd_valid_o,
        loop_rd_valid_o,
        sc_rd_valid_o,
        itt_rd_valid_o,
        loop_s3_valid_o,
        ovr_s4_o.valid,
        idle_o
      }
  ));

  // Replayed blocks come from the recording and read no array
  ReplayKeepsStart_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ftq_alloc_valid_o && s1_replay |-> s1_replay_pred.start == s1_pc_q);

  ReplayReadsNothing_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_fire && s1_replay |-> !ubtb_lookup_valid_o && !btb_rd_valid_o && !dir_rd_valid_o);

  ReplayFillsNothing_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_q.replay |-> !ubtb_s3_valid_o && !s3_q.btb_hit && s3_q.tage_dir == 2'b00);

  AllocPredKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ftq_alloc_valid_o |-> !$isunknown(
      {s1_pc_q, s1_pred}
  ));
`endif

endmodule
