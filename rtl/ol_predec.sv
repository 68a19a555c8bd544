// Predecode and decode-time checks

module ol_predec
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type fetch_rsp_t = ol_fetch_rsp_t,
    parameter type redirect_t = ol_redirect_t,
    parameter type decode_t = ol_decode_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Flush sources and the flush broadcast
    // Predecode reads only the block, whole flag and source of a flush. The broadcast is read by
    // the assertions alone, because its select waits for the late override decisions.
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_flush_t redir_flush_i,
    input ol_flush_t ovr_s4_i,
    input ol_flush_t ovr_s3_i,
    input ol_flush_t flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pc_t       ras_restore_pc_i,

    // Fetch responses
    input  logic       rsp_valid_i,
    output logic       rsp_ready_o,
    input  fetch_rsp_t rsp_i,
    input  ftq_id_t    rsp_id_i,

    // FTQ entry view
    output ftq_id_t        view_id_o,
    output ftq_id_t        view_next_id_o,
    input  logic           view_final_i,
    // History, path and return-stack fields of the prediction are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ol_pred_t       view_pred_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_id_t        view_ctx_i,
    input  ol_lpbuf_mark_t view_mark_i,
    input  logic           view_next_valid_i,
    input  pc_t            view_next_start_i,

    // Decode redirect and decode-time training
    output logic       dec_redir_valid_o,
    output redirect_t  dec_redir_o,
    output logic       dec_redir_ras_o,
    output logic       upd_valid_o,
    output ol_update_t upd_o,

    // Loop storage, written by captured blocks and read by replayed ones
    output logic                                     cap_valid_o,
    output lpbuf_blk_t                               cap_index_o,
    output blk_len_t                                 cap_len_o,
    output logic                                     cap_ok_o,
    output logic       [Cfg.block_parcels-1:0][15:0] cap_parcels_o,
    output lpbuf_blk_t                               rep_index_o,
    output blk_len_t                                 rep_len_o,
    input  logic                                     rep_served_i,
    output lpbuf_blk_t                               rep_load_idx_o,
    input  logic       [  Cfg.block_parcels:0][15:0] rep_load_data_i,

    // Instructions to the buffer
    output logic    [PredecWidth-1:0] out_valid_o,
    input  logic                      out_ready_i,
    input  logic                      out_space_i,
    output decode_t [PredecWidth-1:0] out_o,
    output logic    [PredecWidth-1:0] out_replay_o
);

  localparam int unsigned Parcels = Cfg.block_parcels;
  localparam int unsigned RspEntries = 4;
  localparam int unsigned RspIdxBits = $clog2(RspEntries);

  typedef logic [Parcels-1:0] parcel_mask_t;
  typedef logic [RspIdxBits-1:0] rsp_idx_t;
  typedef logic [RspIdxBits:0] rsp_count_t;

  // Final prediction fields used here
  typedef struct packed {
    pc_t              start;
    blk_len_t         len;
    slot_info_t [1:0] slot;
    logic             taken;
    logic             tslot;
    pc_t              next;
    ctx_id_t          ctx;
  } block_t;

  // Decode redirect progress
  typedef enum logic [2:0] {
    REDIR_NONE  = 3'd0,
    REDIR_LOAD  = 3'd1,
    REDIR_RAISE = 3'd2,
    REDIR_RAS   = 3'd3,
    REDIR_DONE  = 3'd4
  } redir_state_t;

  // Age order of two live block IDs, at most 32 apart
  function automatic logic younger(ftq_id_t a, ftq_id_t b);
    ftq_id_t diff;
    diff = a - b;
    return diff != '0 && (!diff[FtqIdxBits] || diff[FtqIdxBits-1:0] == '0);
  endfunction

  // A flush removes every younger block, and its own block too when whole is set
  function automatic logic removed(ftq_id_t a, logic valid, ftq_id_t id, logic whole);
    return valid && (younger(a, id) || (a == id && whole));
  endfunction

  function automatic pc_t insn_size(logic rvc);
    return rvc ? pc_t'(1) : pc_t'(2);
  endfunction

  // Select the flush source in the order of the FTQ
  // Every compare below is made once per source from early inputs, and the late override valids
  // only pick among the results, to keep the S3 and S4 decisions off the queue and ID logic.
  localparam int unsigned Sources = 3;

  ol_flush_t [Sources-1:0] source;
  logic [Sources-1:0] pick;
  logic flush_valid;
  logic flush_decode;

  assign source = {ovr_s3_i, ovr_s4_i, redir_flush_i};
  assign pick[0] = redir_flush_i.valid;
  assign pick[1] = !redir_flush_i.valid && ovr_s4_i.valid;
  assign pick[2] = !redir_flush_i.valid && !ovr_s4_i.valid && ovr_s3_i.valid;
  assign flush_valid = pick != '0;
  assign flush_decode = redir_flush_i.valid && redir_flush_i.src == SRC_DECODE;

  // Removal of a block by the picked flush
  function automatic logic removed_by(ftq_id_t a, logic [Sources-1:0] picked,
                                      ol_flush_t [Sources-1:0] flushes);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < Sources; s++) begin
      hit = hit | (picked[s] && removed(a, 1'b1, flushes[s].id, flushes[s].whole));
    end
    return hit;
  endfunction

  // Response queue

  fetch_rsp_t rsp_q[RspEntries];
  ftq_id_t rsp_id_q[RspEntries];
  rsp_idx_t rsp_head_q;
  rsp_count_t rsp_count_q;
  rsp_count_t rsp_count_d;
  logic rsp_write;
  logic rsp_push;
  logic rsp_pop;
  logic rsp_pop_early;
  logic rsp_head_valid;
  fetch_rsp_t rsp_head;
  ftq_id_t rsp_head_id;
  rsp_count_t [Sources-1:0] rsp_kept;
  logic [Sources-1:0] rsp_push_by;
  rsp_idx_t rsp_write_idx;

  assign rsp_ready_o = rsp_count_q != rsp_count_t'(RspEntries);
  assign rsp_head_valid = rsp_count_q != '0;
  assign rsp_head = rsp_q[rsp_head_q];
  assign rsp_head_id = rsp_id_q[rsp_head_q];

  // Write every offered response behind the queued ones
  // A response is younger than every queued one, so a flush that keeps it keeps the whole queue
  // and its slot is the same with or without a flush. One that the flush removes lands in a free
  // slot and is not counted.
  assign rsp_write = rsp_valid_i && rsp_ready_o;
  assign rsp_write_idx = rsp_head_q + rsp_idx_t'(rsp_count_q);
  assign rsp_push = rsp_write && !removed_by(rsp_id_i, pick, source);

  // Count the responses each flush source keeps, a prefix in block order
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      rsp_kept[s] = '0;
      rsp_push_by[s] = rsp_write && !removed(rsp_id_i, 1'b1, source[s].id, source[s].whole);
      for (int unsigned e = 0; e < RspEntries; e++) begin
        if (rsp_count_t'(e) < rsp_count_q && !removed(
                rsp_id_q[rsp_head_q+rsp_idx_t'(e)], 1'b1, source[s].id, source[s].whole
            )) begin
          rsp_kept[s] = rsp_kept[s] + rsp_count_t'(1);
        end
      end
    end
  end

  // Pick the count last
  always_comb begin
    rsp_count_d = rsp_count_q - rsp_count_t'(rsp_pop_early) + rsp_count_t'(rsp_write);
    for (int s = 0; s < Sources; s++) begin
      if (pick[s]) begin
        rsp_count_d = rsp_kept[s] + rsp_count_t'(rsp_push_by[s]);
      end
    end
  end

  // Update queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_head_q  <= '0;
      rsp_count_q <= '0;
    end else begin
      rsp_count_q <= rsp_count_d;
      if (!flush_valid) begin
        rsp_head_q <= rsp_head_q + rsp_idx_t'(rsp_pop_early);
      end
    end
  end

  // Store responses
  always_ff @(posedge clk_i) begin
    if (rsp_write) begin
      rsp_q[rsp_write_idx] <= rsp_i;
      rsp_id_q[rsp_write_idx] <= rsp_id_i;
    end
  end

  // Final prediction capture

  ftq_id_t load_id_q;
  ftq_id_t load_after_q;
  ftq_id_t load_id_d;
  logic b_valid_q;
  ftq_id_t b_id_q;
  block_t b_blk_q;
  ol_lpbuf_mark_t b_mark_q;
  logic [Parcels:0][15:0] b_rep_parcels_q;
  logic b_load;
  logic b_load_early;
  logic b_to_c;
  logic b_to_c_early;
  logic b_to_c_idle;
  logic b_to_c_fire;
  ftq_id_t [Sources-1:0] load_restart;
  ftq_id_t load_hold;
  ftq_id_t load_step;

  assign view_id_o = load_id_q;
  assign b_load_early = view_final_i && (!b_valid_q || b_to_c_early);
  assign b_load = b_load_early && !flush_valid;

  // Prepare the next block and the first one a flush keeps, so that the late view_final_i
  // only picks one. The next ID is kept in a register of its own to keep the increment off
  // that select.
  always_comb begin
    load_hold = load_id_q;
    load_step = load_after_q;
    for (int s = 0; s < Sources; s++) begin
      load_restart[s] = load_id_q;
      if (removed(load_id_q, 1'b1, source[s].id, source[s].whole)) begin
        load_restart[s] = source[s].whole ? source[s].id : source[s].id + ftq_id_t'(1);
      end
      if (pick[s]) begin
        load_hold = load_restart[s];
        load_step = load_restart[s];
      end
    end
  end

  // The FTQ reads the view one cycle ahead
  assign load_id_d = b_load_early ? load_step : load_hold;
  assign view_next_id_o = load_id_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_id_q    <= '0;
      load_after_q <= ftq_id_t'(1);
    end else begin
      load_id_q    <= load_id_d;
      load_after_q <= load_id_d + ftq_id_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_mark_q  <= '0;
    end else if (flush_valid) begin
      if (removed_by(b_id_q, pick, source)) begin
        b_valid_q <= 1'b0;
      end
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_id_q    <= load_id_q;
      b_mark_q  <= view_mark_i;
    end else if (b_to_c) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_blk_q.start <= view_pred_i.start;
      b_blk_q.len   <= view_pred_i.len;
      b_blk_q.slot  <= view_pred_i.slot;
      b_blk_q.taken <= view_pred_i.taken;
      b_blk_q.tslot <= view_pred_i.tslot;
      b_blk_q.next  <= view_pred_i.next;
      b_blk_q.ctx   <= view_ctx_i;
      if (view_mark_i.replay) begin
        b_rep_parcels_q <= rep_load_data_i;
      end
    end
  end

  // Block scan: boundaries, faults and the rules, one block per cycle

  parcel_mask_t scan_keep;
  logic scan_skip;
  logic scan_named;
  parcel_t scan_named_off;
  predec_rule_t scan_rule;
  logic scan_fault_kept;
  logic scan_fault_rvc;
  logic scan_cross_kept;
  logic scan_strad_kept;
  predec_last_t scan_last;

  // Hold after a delivered fault
  logic fault_hold_q;
  ftq_id_t fault_id_q;

  // Delivery stages
  // Stage 0 holds the block in delivery and raises its decode redirect. Stage 1 holds the next
  // block of the path, already scanned, so that the lanes stage 0 leaves free run on into it.
  typedef struct packed {
    logic         valid;
    ftq_id_t      id;
    logic         replay;
    parcel_mask_t last_mask;
    parcel_mask_t rem;
    blk_len_t     count;
    logic         strad;
    logic         strad_wait;
    logic         head_err;
    logic         named;
    parcel_t      named_off;
    predec_rule_t rule;
    predec_last_t last;
    logic         fault_rvc;
    redir_state_t redir;
  } stage_t;

  typedef struct packed {
    block_t                   blk;
    logic [Parcels-1:0][15:0] parcels;
    logic [15:0]              strad_upper;
  } stage_data_t;

  stage_t [1:0] c_q;
  stage_data_t [1:0] c_data_q;

  // Carry from a straddling instruction of the previous block
  logic carry_q;
  ftq_id_t carry_id_q;
  logic [1:0] carry_out;

  assign carry_out[0] = c_q[0].strad && !c_q[0].named;
  assign carry_out[1] = c_q[1].strad && !c_q[1].named;
  assign scan_skip = c_q[1].valid ? carry_out[1] :
      c_q[0].valid ? carry_out[0] : carry_q && carry_id_q == b_id_q;

  // Take a replayed block from the loop storage, unchecked
  logic [Parcels-1:0][15:0] scan_parcels;
  logic scan_err;
  logic head_err;

  assign scan_parcels = b_mark_q.replay ? b_rep_parcels_q[Parcels-1:0] : rsp_head.parcels;
  assign scan_err = !b_mark_q.replay && rsp_head.err;
  assign head_err = rsp_head.err && rsp_head.err_parcel == '0;

  // Find the boundaries and apply the rules
  ol_predec_scan #(
      .Cfg(Cfg)
  ) u_scan (
      .parcels_i   (scan_parcels),
      .err_i       (scan_err),
      .err_parcel_i(rsp_head.err_parcel),
      .skip_i      (scan_skip),
      .check_i     (!b_mark_q.replay),
      .start_i     (b_blk_q.start),
      .len_i       (b_blk_q.len),
      .slots_i     (b_blk_q.slot),
      .taken_i     (b_blk_q.taken),
      .tslot_i     (b_blk_q.tslot),
      .next_i      (b_blk_q.next),
      .keep_o      (scan_keep),
      .named_o     (scan_named),
      .named_off_o (scan_named_off),
      .rule_o      (scan_rule),
      .last_o      (scan_last),
      .fault_kept_o(scan_fault_kept),
      .fault_rvc_o (scan_fault_rvc),
      .cross_kept_o(scan_cross_kept),
      .strad_kept_o(scan_strad_kept)
  );

  // Mark the last kept instruction, registered to keep the search off the lane packing
  parcel_mask_t scan_last_mask;

  always_comb begin
    for (int unsigned i = 0; i < Parcels; i++) begin
      scan_last_mask[i] = scan_keep[i] && (scan_keep >> (i + 1)) == '0;
    end
  end

  // Form the stage of a block taken for delivery
  logic replay_unkept;
  stage_t enter;
  stage_data_t enter_data;

  always_comb begin
    enter = '0;
    enter.valid = 1'b1;
    enter.id = b_id_q;
    enter.replay = b_mark_q.replay;
    if (replay_unkept) begin
      // Remove the block whole and fetch it again, because the storage cannot serve it
      enter.named = 1'b1;
      enter.rule  = RULE_UNKEPT;
      enter.last  = LAST_NAMED;
      enter.redir = REDIR_LOAD;
    end else begin
      enter.last_mask = scan_last_mask;
      enter.rem = scan_keep;
      enter.count = blk_len_t'($countones(scan_keep));
      enter.strad = scan_cross_kept;
      enter.strad_wait = scan_strad_kept && !b_mark_q.replay;
      enter.head_err = !b_mark_q.replay && head_err;
      enter.named = scan_named;
      enter.named_off = scan_named_off;
      enter.rule = scan_rule;
      enter.last = scan_last;
      enter.fault_rvc = scan_fault_rvc;
      enter.redir = scan_named ? REDIR_LOAD : REDIR_NONE;
    end
    enter_data.blk = b_blk_q;
    enter_data.parcels = scan_parcels;
    enter_data.strad_upper = b_rep_parcels_q[Parcels];
  end

  // Lanes of both stages

  logic [1:0][Parcels-1:0][31:0] c_word;
  parcel_mask_t [1:0] c_rvc;
  blk_len_t [1:0] rem_count;
  logic [1:0] hold_last;
  logic redir_idle;
  logic run_on;
  logic [1:0] lanes_on;
  blk_len_t [1:0] first_lane;
  logic [1:0] named_taken;
  pc_t [1:0] named_target;
  logic [1:0][PredecWidth-1:0] lane_valid;
  decode_t [1:0][PredecWidth-1:0] lane;
  parcel_mask_t [1:0] delivered;
  // The last offset of stage 1 is not needed, because only stage 0 names an instruction.
  /* verilator lint_off UNUSEDSIGNAL */
  parcel_t [1:0] last_off;
  /* verilator lint_on UNUSEDSIGNAL */
  parcel_mask_t [1:0] rem_next;
  blk_len_t [1:0] count_next;
  redirect_t redir_q;

  // Hold the last instruction of stage 0 until its redirect is taken or its second half is
  // known. Stage 1 holds a named last instruction until the block reaches stage 0.
  assign hold_last[0] = (c_q[0].named && c_q[0].redir != REDIR_DONE) || c_q[0].strad_wait;
  assign hold_last[1] = c_q[1].named || c_q[1].strad_wait;
  assign redir_idle = c_q[0].redir == REDIR_NONE || c_q[0].redir == REDIR_DONE;

  // Run on into stage 1 when stage 0 delivers the rest of its block and leaves a lane free.
  // Both terms come from registers, so the second packer starts in parallel with the first.
  assign run_on = c_q[0].valid && redir_idle && !hold_last[0] &&
      rem_count[0] < blk_len_t'(PredecWidth);
  assign lanes_on[0] = c_q[0].valid;
  assign lanes_on[1] = c_q[1].valid && run_on;
  assign first_lane[0] = '0;
  assign first_lane[1] = rem_count[0];
  assign named_taken[0] = redir_q.taken;
  assign named_target[0] = redir_q.target;
  assign named_taken[1] = 1'b0;
  assign named_target[1] = '0;

  for (genvar s = 0; s < 2; s++) begin : gen_stage
    // Instruction words, one at parcel 15 completed from the next block
    for (genvar i = 0; i < Parcels; i++) begin : gen_word
      logic [15:0] upper;
      if (i + 1 < Parcels) begin : gen_upper
        assign upper = c_data_q[s].parcels[i+1];
      end else begin : gen_last
        assign upper = c_data_q[s].strad_upper;
      end
      assign c_word[s][i] = {upper, c_data_q[s].parcels[i]};
      assign c_rvc[s][i]  = c_data_q[s].parcels[i][1:0] != 2'b11;
    end

    // Keep the count of remaining instructions in a register, so that the second packer starts
    // without an adder tree in front
    assign rem_count[s] = c_q[s].count;

    // Pack the deliverable instructions into the lanes
    ol_predec_lanes #(
        .Cfg     (Cfg),
        .decode_t(decode_t)
    ) u_lanes (
        .valid_i       (lanes_on[s]),
        .first_lane_i  (first_lane[s]),
        .id_i          (c_q[s].id),
        .start_i       (c_data_q[s].blk.start),
        .taken_i       (c_data_q[s].blk.taken),
        .next_i        (c_data_q[s].blk.next),
        .last_mask_i   (c_q[s].last_mask),
        .rem_i         (c_q[s].rem),
        .word_i        (c_word[s]),
        .rvc_i         (c_rvc[s]),
        .hold_last_i   (hold_last[s]),
        .last_i        (c_q[s].last),
        .fault_rvc_i   (c_q[s].fault_rvc),
        .named_taken_i (named_taken[s]),
        .named_target_i(named_target[s]),
        .valid_o       (lane_valid[s]),
        .lane_o        (lane[s]),
        .delivered_o   (delivered[s]),
        .last_off_o    (last_off[s])
    );
  end

  // Merge the lanes, stage 0 first
  // The select comes from registers and not from the packer's valid bits, because it fans out to
  // every bit of the lane. Stage 1 takes lanes only in a cycle where stage 0 delivers all of its
  // remaining instructions.
  logic [PredecWidth-1:0] from_next;

  always_comb begin
    for (int unsigned k = 0; k < PredecWidth; k++) begin
      from_next[k] = run_on && blk_len_t'(k) >= rem_count[0];
      out_valid_o[k] = lane_valid[0][k] || lane_valid[1][k];
      out_o[k] = from_next[k] ? lane[1][k] : lane[0][k];
      out_replay_o[k] = from_next[k] ? c_q[1].replay : c_q[0].replay;
    end
  end

  // Delivery progress

  logic out_fire;
  logic c_finish;
  logic c_finish_idle;
  logic c_finish_fire;
  logic c_free_idle;
  logic b_take;
  logic cap_early;
  logic n_finish;
  logic c_advance;
  logic c_move;
  logic c_load;
  logic n_load;
  logic b_to_current;
  logic strad_fault_wait;

  assign out_fire = out_valid_o[0] && out_ready_i;
  assign rem_next[0] = out_fire ? c_q[0].rem & ~delivered[0] : c_q[0].rem;
  assign rem_next[1] = out_fire ? c_q[1].rem & ~delivered[1] : c_q[1].rem;
  assign count_next[0] = out_fire ? c_q[0].count - blk_len_t'($countones(
      lane_valid[0]
  )) : c_q[0].count;
  assign count_next[1] = out_fire ? c_q[1].count - blk_len_t'($countones(
      lane_valid[1]
  )) : c_q[1].count;

  // Finish a stage when its last lanes go, counted from registers to keep the packers off the
  // path to the FTQ view. The terms with and without a transfer are formed apart, because the
  // take of the next block pairs them with the buffer space instead of out_ready_i. The transfer
  // term leaves out the lane 0 valid: stage 0 offers lane 0 whenever it has instructions left and
  // holds none back, and with none left it finishes without a transfer.
  assign c_finish_idle = c_q[0].valid && redir_idle && c_q[0].rem == '0;
  assign c_finish_fire = c_q[0].valid && redir_idle && !hold_last[0] &&
      rem_count[0] <= blk_len_t'(PredecWidth);
  assign c_finish = c_finish_idle || (out_ready_i && c_finish_fire);
  assign n_finish = c_q[1].valid && c_finish && !hold_last[1] && (c_q[1].rem == '0 ||
      (out_fire && run_on && rem_count[0] + rem_count[1] <= blk_len_t'(PredecWidth)));

  // Take the next block into stage 0 when both stages empty, else into stage 1
  assign c_free_idle = !c_q[0].valid || !c_q[1].valid || c_finish_idle;
  assign b_to_current = !c_q[0].valid || (c_finish && (!c_q[1].valid || n_finish));

  // Wait while the straddling instruction of stage 0 faults in the response at the head, because
  // the next block is younger than the fault
  assign strad_fault_wait = c_q[0].valid && c_q[0].strad_wait && !c_q[1].valid && head_err;

  assign b_take = b_valid_q && (rsp_head_valid || b_mark_q.replay) && !fault_hold_q &&
      !strad_fault_wait;
  assign b_to_c_idle = b_take && c_free_idle;
  assign b_to_c_fire = b_take && c_finish_fire;

  // Take the next block on the buffer space rather than on out_ready_i, which waits for the flush
  // broadcast. The two differ only in a flush cycle, where every use of the early terms is masked.
  assign b_to_c_early = b_to_c_idle || (out_space_i && b_to_c_fire);
  assign b_to_c = b_to_c_early && !flush_valid;
  assign rsp_pop_early = b_to_c_early && !b_mark_q.replay;
  assign rsp_pop = b_to_c && !b_mark_q.replay;

  assign c_advance = !flush_valid && (!c_q[0].valid || c_finish);
  assign c_move = c_advance && c_q[1].valid && !n_finish;
  assign c_load = b_to_c && b_to_current;
  assign n_load = b_to_c && !b_to_current;

  // Write a captured block into the loop storage as it is taken for delivery
  // A capture is not kept when a block of it is cut or faults.
  assign cap_early = b_to_c_early && b_mark_q.capture && !redir_flush_i.valid && !ovr_s4_i.valid;
  assign cap_valid_o = cap_early && !ovr_s3_i.valid;
  assign cap_index_o = b_mark_q.index;
  assign cap_len_o = b_blk_q.len;
  assign cap_ok_o = !scan_named && !scan_fault_kept;
  assign cap_parcels_o = rsp_head.parcels;
  assign rep_index_o = b_mark_q.index;

  // Read a replayed block from the loop storage as it loads, to keep the read off the scan
  assign rep_load_idx_o = view_mark_i.index;

  assign rep_len_o = b_blk_q.len;
  assign replay_unkept = b_mark_q.replay && !rep_served_i;

  // Flush outcome for both stages
  logic [1:0] c_kill;
  logic c_ack;

  always_comb begin
    for (int unsigned st = 0; st < 2; st++) begin
      logic [Sources-1:0] kill_by;
      for (int s = 0; s < Sources; s++) begin
        kill_by[s] = removed(c_q[st].id, 1'b1, source[s].id, source[s].whole) ||
            (c_q[st].id == source[s].id && !(s == 0 && flush_decode));
      end
      c_kill[st] = c_q[st].valid && (pick & kill_by) != '0;
    end
  end

  assign c_ack = flush_decode && c_q[0].valid && c_q[0].redir == REDIR_RAISE && !c_kill[0];

  // Keep the carry over the removal of an unserved replay, which restarts at its own start, so
  // the block fetched in its place also starts at parcel 1
  logic carry_stays;
  logic carry_drop;
  assign carry_stays = flush_decode && c_q[0].valid && c_q[0].rule == RULE_UNKEPT;
  assign carry_drop  = removed_by(carry_id_q, pick, source) && !carry_stays;

  // Second half of a straddling instruction, and the redirect payload

  logic strad_check;
  logic [15:0] second_half;
  parcel_t strad_off;
  logic [31:0] check_word;
  logic check_rvc;
  br_kind_t check_kind;
  pc_t check_imm;
  logic late_fault;
  logic late_jal;
  logic late_ret;
  logic late_named;
  pc_t named_pc;
  pc_t named_add;

  // Take the second half from stage 1 once the next block has moved there
  assign second_half = c_q[1].valid ? c_data_q[1].parcels[0] : rsp_head.parcels[0];
  assign late_fault = c_q[1].valid ? c_q[1].head_err : head_err;
  assign strad_check = c_q[0].valid && c_q[0].strad_wait && (c_q[1].valid || rsp_head_valid) &&
      !flush_valid;
  assign strad_off = parcel_t'(c_data_q[0].blk.len - blk_len_t'(1));
  assign check_word = c_q[0].redir == REDIR_LOAD ? c_word[0][c_q[0].named_off] :
                                                   {second_half, c_data_q[0].parcels[strad_off]};

  ol_predec_insn u_check_insn (
      .insn_i(check_word),
      .rvc_o (check_rvc),
      .kind_o(check_kind),
      .imm_o (check_imm)
  );

  assign late_jal = check_kind == BR_JAL || check_kind == BR_CALL;
  assign late_ret = check_kind == BR_RET || check_kind == BR_RETCALL;
  assign late_named = !late_fault && (late_jal || late_ret ||
      (c_data_q[0].blk.taken && c_data_q[0].blk.slot[c_data_q[0].blk.tslot].pos == strad_off));

  // Form the redirect target
  assign named_pc = c_data_q[0].blk.start + pc_t'(c_q[0].named_off);
  always_comb begin
    case (c_q[0].rule)
      RULE_JAL:        named_add = check_imm;
      RULE_INCOMPLETE: named_add = '0;
      RULE_UNKEPT:     named_add = '0;
      RULE_EMPTY:      named_add = pc_t'(1);
      default:         named_add = insn_size(check_rvc);
    endcase
  end

  // Delivery state

  logic upd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_q         <= '0;
      carry_q     <= 1'b0;
      carry_id_q  <= '0;
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= c_ack && (c_q[0].rule == RULE_JAL || c_q[0].rule == RULE_RET);

      // Remember a straddle into the next block
      if (n_finish && !flush_valid) begin
        carry_q    <= carry_out[1];
        carry_id_q <= c_q[1].id + ftq_id_t'(1);
      end else if (c_finish && !flush_valid) begin
        carry_q    <= carry_out[0];
        carry_id_q <= c_q[0].id + ftq_id_t'(1);
      end else if (carry_drop) begin
        carry_q <= 1'b0;
      end

      // Stage 0
      if (c_kill[0]) begin
        c_q[0].valid <= 1'b0;
        c_q[0].redir <= REDIR_NONE;
      end else if (c_move) begin
        c_q[0]       <= c_q[1];
        c_q[0].rem   <= rem_next[1];
        c_q[0].count <= count_next[1];
      end else if (c_load) begin
        c_q[0] <= enter;
      end else if (c_advance) begin
        c_q[0].valid <= 1'b0;
      end else if (c_q[0].valid) begin
        c_q[0].rem   <= rem_next[0];
        c_q[0].count <= count_next[0];

        // Resolve the straddling instruction
        if (strad_check) begin
          c_q[0].strad_wait <= 1'b0;
          if (late_fault) begin
            c_q[0].last      <= LAST_FAULT;
            c_q[0].fault_rvc <= 1'b0;
          end else if (late_named) begin
            c_q[0].named     <= 1'b1;
            c_q[0].named_off <= strad_off;
            c_q[0].rule      <= late_jal ? RULE_JAL : late_ret ? RULE_RET : RULE_MISMATCH;
            c_q[0].last      <= LAST_NAMED;
            c_q[0].redir     <= REDIR_LOAD;
          end
        end

        // Advance the decode redirect
        case (c_q[0].redir)
          REDIR_LOAD: c_q[0].redir <= REDIR_RAISE;
          REDIR_RAISE: begin
            if (c_ack) begin
              c_q[0].redir <= c_q[0].rule == RULE_RET ? REDIR_RAS : REDIR_DONE;
            end
          end
          REDIR_RAS:  c_q[0].redir <= REDIR_DONE;
          default:    ;
        endcase
      end

      // Stage 1, dropped behind a straddling instruction that faults
      if (c_kill[1] || (strad_check && late_fault)) begin
        c_q[1].valid <= 1'b0;
      end else if (n_load) begin
        c_q[1] <= enter;
      end else if (c_advance) begin
        c_q[1].valid <= 1'b0;
      end
    end
  end

  // Stop taking blocks behind a delivered fault until a flush names its block or an older one.
  // The boundaries past the fault are unknown, and the trap or an older redirect removes every
  // younger block anyway.
  logic [Sources-1:0] fault_release;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      fault_release[s] = !younger(source[s].id, fault_id_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_hold_q <= 1'b0;
      fault_id_q   <= '0;
    end else if (flush_valid) begin
      if ((pick & fault_release) != '0) fault_hold_q <= 1'b0;
    end else if (b_to_c && scan_last == LAST_FAULT) begin
      fault_hold_q <= 1'b1;
      fault_id_q   <= b_id_q;
    end else if (strad_check && late_fault) begin
      fault_hold_q <= 1'b1;
      fault_id_q   <= c_q[0].id;
    end
  end

  // Block data
  always_ff @(posedge clk_i) begin
    if (c_move) begin
      c_data_q[0] <= c_data_q[1];
    end else if (c_load) begin
      c_data_q[0] <= enter_data;
    end else if (strad_check) begin
      c_data_q[0].strad_upper <= second_half;
    end
    if (n_load) begin
      c_data_q[1] <= enter_data;
    end
  end

  // Redirect payload, the return target replaced once the return stack gives it
  always_ff @(posedge clk_i) begin
    if (c_q[0].valid && c_q[0].redir == REDIR_LOAD) begin
      redir_q <= '0;
      redir_q.id <= c_q[0].id;
      redir_q.off <= c_q[0].named_off;
      redir_q.rvc <= c_q[0].rule == RULE_EMPTY ||
          (c_q[0].rule != RULE_INCOMPLETE && c_q[0].rule != RULE_UNKEPT && check_rvc);
      redir_q.kind <= c_q[0].rule == RULE_INCOMPLETE || c_q[0].rule == RULE_EMPTY ||
          c_q[0].rule == RULE_UNKEPT ? BR_NONE : check_kind;
      redir_q.taken <= c_q[0].rule == RULE_JAL || c_q[0].rule == RULE_RET;
      redir_q.cut_before <= c_q[0].rule == RULE_INCOMPLETE || c_q[0].rule == RULE_EMPTY ||
          c_q[0].rule == RULE_UNKEPT;
      redir_q.target <= named_pc + named_add;
      redir_q.cause <= CAUSE_BRANCH;
    end else if (c_q[0].valid && c_q[0].redir == REDIR_RAS) begin
      redir_q.target <= ras_restore_pc_i;
    end
  end

  // Decode redirect and training outputs

  assign dec_redir_valid_o = c_q[0].valid && c_q[0].redir == REDIR_RAISE;
  assign dec_redir_o = redir_q;
  assign dec_redir_ras_o = dec_redir_valid_o && c_q[0].rule == RULE_RET;

  always_comb begin
    upd_o = '0;
    upd_o.src = UPD_DECODE;
    upd_o.start = c_data_q[0].blk.start;
    upd_o.ctx = c_data_q[0].blk.ctx;
    upd_o.slot = c_data_q[0].blk.slot;
    upd_o.new_valid = 1'b1;
    upd_o.new_pos = redir_q.off;
    upd_o.new_kind = redir_q.kind;
    upd_o.new_rvc = redir_q.rvc;
    upd_o.new_target = c_q[0].rule == RULE_RET ? ras_restore_pc_i : redir_q.target;
    upd_o.new_taken = 1'b1;
  end
  assign upd_valid_o = upd_valid_q;

  // Assertions

`ifndef SYNTHESIS
  // Response queue
  RspNoOverflow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push |-> rsp_count_q < rsp_count_t'(RspEntries));
  RspPopNonEmpty_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_pop |-> rsp_head_valid);
  RspInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !b_mark_q.replay && rsp_head_valid |-> rsp_head_id == b_id_q);
  ReplayNoResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && b_mark_q.replay && rsp_head_valid |-> younger(
      rsp_head_id, b_id_q
  ));
  // The first recorded block follows the closing branch, so only a later one starts with the
  // second half of a straddling instruction
  ReplayCarryInside_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_to_c && b_mark_q.replay && rep_served_i && scan_skip |-> b_mark_q.index != '0);
  // A replayed block takes the second half of its straddling instruction from the loop storage
  for (genvar s = 0; s < 2; s++) begin : gen_replay_check
    ReplayNoWait_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c_q[s].valid && c_q[s].replay |-> !c_q[s].strad_wait);
  end
  ReplayUnchecked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_to_c && b_mark_q.replay && rep_served_i |-> !scan_named && !scan_fault_kept);
  // A flush that keeps an arriving response keeps every queued one
  RspFlushKeepsQueue_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push && flush_valid |-> rsp_count_d == rsp_count_q + rsp_count_t'(1));
  StradNextResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      strad_check && !c_q[1].valid |-> rsp_head_id == c_q[0].id + ftq_id_t'(1));

  // Stage 1 holds the fetched block right after stage 0, and only stage 0 waits for a second half
  NextFollows_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_q[1].valid |-> c_q[0].valid && c_q[1].id == c_q[0].id + ftq_id_t'(1));
  NextNoWait_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_q[1].valid && c_q[0].strad_wait |-> !c_q[1].replay);

  // The next block starts where the final prediction says
  NextStart_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      view_final_i && view_next_valid_i && !flush_i.valid |->
      view_next_start_i == view_pred_i.next);

  // The local source pick gives the FTQ's flush
  ol_flush_t flush_picked;

  always_comb begin
    flush_picked = '0;
    for (int s = 0; s < Sources; s++) begin
      if (pick[s]) flush_picked = source[s];
    end
  end

  // The next load ID and the capture follow the flush pick
  LoadAfter_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_after_q == load_id_q + ftq_id_t'(1));
  CaptureFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_valid_o == (b_to_c && b_mark_q.capture));

  // Load a replay beside its own capture only for block 0, which the loop buffer forwards exactly
  ReplayBesideCapture_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_load && view_mark_i.replay && cap_valid_o && cap_index_o == rep_load_idx_o |->
      rep_load_idx_o == '0);

  // The buffer space and the local flush pick give the ready input
  ReadyDecode_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_ready_i == (out_space_i && !flush_valid));
  FinishPrepared_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_finish == (c_q[0].valid && redir_idle && (c_q[0].rem == '0 ||
      (out_fire && !hold_last[0] && rem_count[0] <= blk_len_t'(PredecWidth)))));

  FlushPickAgrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_picked == flush_i);

  // A latched final block is never named by a flush
  FlushSparesLatched_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i.valid && b_valid_q |-> flush_i.id != b_id_q);

  // Every decode redirect is taken or overtaken by a back-end redirect in its cycle
  RedirTaken_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_redir_valid_o |-> flush_i.valid &&
      (flush_i.src == SRC_DECODE || flush_i.src == SRC_BACKEND));
  DecodeFlushIsOurs_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_decode |-> dec_redir_valid_o && flush_i.id == dec_redir_o.id);

  // A back-end redirect names only delivered instructions of a block in delivery
  parcel_mask_t below_cut;
  assign below_cut = (parcel_mask_t'(1) << flush_i.cut) - parcel_mask_t'(1);
  for (genvar s = 0; s < 2; s++) begin : gen_stage_check
    BackendCutDelivered_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i.valid && flush_i.src == SRC_BACKEND && c_q[s].valid && flush_i.id == c_q[s].id &&
        !flush_i.whole |-> (c_q[s].rem & below_cut) == '0);

    // Nothing younger than a delivered fault is taken while it stands
    FaultHoldLive_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fault_hold_q && c_q[s].valid |-> !younger(
        c_q[s].id, fault_id_q
    ));
  end

  // Lanes
  LanesContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o & (out_valid_o + PredecWidth'(1))) == '0);
  LanesDisjoint_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lane_valid[0] & from_next) == '0 && (lane_valid[1] & ~from_next) == '0);
  NoTransferInFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> !out_fire);
  LanesHold_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o[0] && !out_ready_i && !flush_i.valid |=>
      out_valid_o[0] && out_o[0] == $past(
      out_o[0]
  ));
  // The finish terms counted from registers agree with the packed lanes
  for (genvar s = 0; s < 2; s++) begin : gen_count_check
    CountMatches_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        c_q[s].valid |-> c_q[s].count == blk_len_t'($countones(
        c_q[s].rem
    )));
  end
  FinishAgrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_q[0].valid && redir_idle |-> c_finish == (rem_next[0] == '0));
  NextFinishAgrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_q[1].valid && c_finish && !c_q[1].named |-> n_finish == (rem_next[1] == '0));
  NamedLast_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_q[0].valid && c_q[0].named && c_q[0].rule != RULE_INCOMPLETE &&
      c_q[0].rule != RULE_EMPTY |-> last_off[0] == c_q[0].named_off);
`endif

endmodule
