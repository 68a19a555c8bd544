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
    output decode_t [PredecWidth-1:0] out_o,
    output logic                      out_replay_o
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
  logic c_free;
  ftq_id_t [Sources-1:0] load_restart;

  assign view_id_o = load_id_q;
  assign b_load_early = view_final_i && (!b_valid_q || b_to_c_early);
  assign b_load = b_load_early && !flush_valid;

  // Step to the next block, or back to the first one a flush keeps
  always_comb begin
    load_id_d = b_load_early ? load_id_q + ftq_id_t'(1) : load_id_q;
    for (int s = 0; s < Sources; s++) begin
      load_restart[s] = load_id_q;
      if (removed(load_id_q, 1'b1, source[s].id, source[s].whole)) begin
        load_restart[s] = source[s].whole ? source[s].id : source[s].id + ftq_id_t'(1);
      end
      if (pick[s]) begin
        load_id_d = load_restart[s];
      end
    end
  end

  // The FTQ reads the view one cycle ahead
  assign view_next_id_o = load_id_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_id_q <= '0;
    end else begin
      load_id_q <= load_id_d;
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

  // Carry from a straddling instruction of the previous block
  logic carry_q;
  ftq_id_t carry_id_q;
  logic c_valid_q;
  logic c_strad_q;
  logic c_named_q;
  logic carry_out;

  assign carry_out = c_strad_q && !c_named_q;
  assign scan_skip = c_valid_q ? carry_out : carry_q && carry_id_q == b_id_q;

  // Take a replayed block from the loop storage, unchecked
  logic [Parcels-1:0][15:0] scan_parcels;
  logic scan_err;

  assign scan_parcels = b_mark_q.replay ? b_rep_parcels_q[Parcels-1:0] : rsp_head.parcels;
  assign scan_err = !b_mark_q.replay && rsp_head.err;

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

  // Delivery stage

  ftq_id_t c_id_q;
  logic c_replay_q;
  block_t c_blk_q;
  logic [Parcels-1:0][15:0] c_parcel_q;
  parcel_mask_t c_keep_q;
  parcel_mask_t c_rem_q;
  logic c_strad_wait_q;
  logic [15:0] c_strad_upper_q;
  predec_last_t c_last_q;
  logic c_fault_rvc_q;
  parcel_t c_named_off_q;
  predec_rule_t c_rule_q;
  redir_state_t c_redir_q;
  redirect_t redir_q;
  logic upd_valid_q;

  parcel_mask_t c_rvc;
  parcel_t strad_off;
  logic [Parcels-1:0][31:0] c_word;
  parcel_t last_off;
  logic hold_last;
  parcel_mask_t delivered;
  logic out_fire;
  parcel_mask_t rem_next;
  logic c_finish;
  logic c_kill;
  logic c_ack;

  assign strad_off = parcel_t'(c_blk_q.len - blk_len_t'(1));

  // Instruction words, one at parcel 15 completed from the next response or the loop storage
  for (genvar i = 0; i < Parcels; i++) begin : gen_word
    logic [15:0] upper;
    if (i + 1 < Parcels) begin : gen_upper
      assign upper = c_parcel_q[i+1];
    end else begin : gen_last
      assign upper = c_strad_upper_q;
    end
    assign c_word[i] = {upper, c_parcel_q[i]};
    assign c_rvc[i]  = c_parcel_q[i][1:0] != 2'b11;
  end

  // Hold the last instruction until its redirect is taken or its second half is known
  assign hold_last = (c_named_q && c_redir_q != REDIR_DONE) || c_strad_wait_q;

  // Pack the deliverable instructions into the lanes
  ol_predec_lanes #(
      .Cfg     (Cfg),
      .decode_t(decode_t)
  ) u_lanes (
      .valid_i       (c_valid_q),
      .id_i          (c_id_q),
      .start_i       (c_blk_q.start),
      .taken_i       (c_blk_q.taken),
      .next_i        (c_blk_q.next),
      .keep_i        (c_keep_q),
      .rem_i         (c_rem_q),
      .word_i        (c_word),
      .rvc_i         (c_rvc),
      .hold_last_i   (hold_last),
      .last_i        (c_last_q),
      .fault_rvc_i   (c_fault_rvc_q),
      .named_taken_i (redir_q.taken),
      .named_target_i(redir_q.target),
      .valid_o       (out_valid_o),
      .lane_o        (out_o),
      .delivered_o   (delivered),
      .last_off_o    (last_off)
  );

  assign out_fire = out_valid_o[0] && out_ready_i;
  assign out_replay_o = c_replay_q;
  assign rem_next = out_fire ? c_rem_q & ~delivered : c_rem_q;
  assign c_finish = c_valid_q && rem_next == '0 &&
      (c_redir_q == REDIR_NONE || c_redir_q == REDIR_DONE);
  assign c_free = !c_valid_q || c_finish;
  assign b_to_c_early = b_valid_q && (rsp_head_valid || b_mark_q.replay) && c_free && !fault_hold_q;
  assign b_to_c = b_to_c_early && !flush_valid;
  assign rsp_pop_early = b_to_c_early && !b_mark_q.replay;
  assign rsp_pop = b_to_c && !b_mark_q.replay;

  // Write a captured block into the loop storage as it is taken for delivery
  // A capture is not kept when a block of it is cut or faults.
  logic replay_unkept;

  assign cap_valid_o = b_to_c && b_mark_q.capture;
  assign cap_index_o = b_mark_q.index;
  assign cap_len_o = b_blk_q.len;
  assign cap_ok_o = !scan_named && !scan_fault_kept;
  assign cap_parcels_o = rsp_head.parcels;
  assign rep_index_o = b_mark_q.index;

  // Read a replayed block from the loop storage as it loads, to keep the read off the scan
  assign rep_load_idx_o = view_mark_i.index;

  assign rep_len_o = b_blk_q.len;
  assign replay_unkept = b_mark_q.replay && !rep_served_i;

  // Flush outcome for the block in delivery
  logic [Sources-1:0] c_kill_by;

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      c_kill_by[s] = removed(c_id_q, 1'b1, source[s].id, source[s].whole) ||
          (c_id_q == source[s].id && !(s == 0 && flush_decode));
    end
  end

  assign c_kill = c_valid_q && (pick & c_kill_by) != '0;
  assign c_ack  = flush_decode && c_valid_q && c_redir_q == REDIR_RAISE && !c_kill;

  // Keep the carry over the removal of an unserved replay, which restarts at its own start, so
  // the block fetched in its place also starts at parcel 1
  logic carry_stays;
  logic carry_drop;
  assign carry_stays = flush_decode && c_valid_q && c_rule_q == RULE_UNKEPT;
  assign carry_drop  = removed_by(carry_id_q, pick, source) && !carry_stays;

  // Second half of a straddling instruction, and the redirect payload

  logic strad_check;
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

  assign strad_check = c_valid_q && c_strad_wait_q && rsp_head_valid && !flush_valid;
  assign check_word = c_redir_q == REDIR_LOAD ? c_word[c_named_off_q] :
                                                {rsp_head.parcels[0], c_parcel_q[strad_off]};

  ol_predec_insn u_check_insn (
      .insn_i(check_word),
      .rvc_o (check_rvc),
      .kind_o(check_kind),
      .imm_o (check_imm)
  );

  assign late_fault = rsp_head.err && rsp_head.err_parcel == '0;
  assign late_jal = check_kind == BR_JAL || check_kind == BR_CALL;
  assign late_ret = check_kind == BR_RET || check_kind == BR_RETCALL;
  assign late_named = !late_fault && (late_jal || late_ret ||
      (c_blk_q.taken && c_blk_q.slot[c_blk_q.tslot].pos == strad_off));

  // Form the redirect target
  assign named_pc = c_blk_q.start + pc_t'(c_named_off_q);
  always_comb begin
    case (c_rule_q)
      RULE_JAL:        named_add = check_imm;
      RULE_INCOMPLETE: named_add = '0;
      RULE_UNKEPT:     named_add = '0;
      RULE_EMPTY:      named_add = pc_t'(1);
      default:         named_add = insn_size(check_rvc);
    endcase
  end

  // Delivery state

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q      <= 1'b0;
      c_id_q         <= '0;
      c_replay_q     <= 1'b0;
      c_rem_q        <= '0;
      c_keep_q       <= '0;
      c_strad_q      <= 1'b0;
      c_strad_wait_q <= 1'b0;
      c_named_q      <= 1'b0;
      c_named_off_q  <= '0;
      c_rule_q       <= RULE_JAL;
      c_last_q       <= LAST_NATURAL;
      c_fault_rvc_q  <= 1'b0;
      c_redir_q      <= REDIR_NONE;
      carry_q        <= 1'b0;
      carry_id_q     <= '0;
      upd_valid_q    <= 1'b0;
    end else begin
      upd_valid_q <= c_ack && (c_rule_q == RULE_JAL || c_rule_q == RULE_RET);

      // Remember a straddle into the next block
      if (c_finish && !flush_valid) begin
        carry_q    <= carry_out;
        carry_id_q <= c_id_q + ftq_id_t'(1);
      end else if (carry_drop) begin
        carry_q <= 1'b0;
      end

      if (c_kill) begin
        c_valid_q <= 1'b0;
        c_redir_q <= REDIR_NONE;
      end else if (b_to_c && replay_unkept) begin
        // Remove the block whole and fetch it again, because the storage cannot serve it
        c_valid_q      <= 1'b1;
        c_id_q         <= b_id_q;
        c_replay_q     <= 1'b1;
        c_keep_q       <= '0;
        c_rem_q        <= '0;
        c_strad_q      <= 1'b0;
        c_strad_wait_q <= 1'b0;
        c_named_q      <= 1'b1;
        c_named_off_q  <= '0;
        c_rule_q       <= RULE_UNKEPT;
        c_last_q       <= LAST_NAMED;
        c_fault_rvc_q  <= 1'b0;
        c_redir_q      <= REDIR_LOAD;
      end else if (b_to_c) begin
        c_valid_q      <= 1'b1;
        c_id_q         <= b_id_q;
        c_replay_q     <= b_mark_q.replay;
        c_keep_q       <= scan_keep;
        c_rem_q        <= scan_keep;
        c_strad_q      <= scan_cross_kept;
        c_strad_wait_q <= scan_strad_kept && !b_mark_q.replay;
        c_named_q      <= scan_named;
        c_named_off_q  <= scan_named_off;
        c_rule_q       <= scan_rule;
        c_last_q       <= scan_last;
        c_fault_rvc_q  <= scan_fault_rvc;
        c_redir_q      <= scan_named ? REDIR_LOAD : REDIR_NONE;
      end else if (c_valid_q) begin
        c_rem_q <= rem_next;
        if (c_finish && !flush_valid) begin
          c_valid_q <= 1'b0;
        end

        // Resolve the straddling instruction
        if (strad_check) begin
          c_strad_wait_q <= 1'b0;
          if (late_fault) begin
            c_last_q      <= LAST_FAULT;
            c_fault_rvc_q <= 1'b0;
          end else if (late_named) begin
            c_named_q     <= 1'b1;
            c_named_off_q <= strad_off;
            c_rule_q      <= late_jal ? RULE_JAL : late_ret ? RULE_RET : RULE_MISMATCH;
            c_last_q      <= LAST_NAMED;
            c_redir_q     <= REDIR_LOAD;
          end
        end

        // Advance the decode redirect
        case (c_redir_q)
          REDIR_LOAD: c_redir_q <= REDIR_RAISE;
          REDIR_RAISE: begin
            if (c_ack) begin
              c_redir_q <= c_rule_q == RULE_RET ? REDIR_RAS : REDIR_DONE;
            end
          end
          REDIR_RAS:  c_redir_q <= REDIR_DONE;
          default:    ;
        endcase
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
      fault_id_q   <= c_id_q;
    end
  end

  // Block data
  always_ff @(posedge clk_i) begin
    if (b_to_c) begin
      c_blk_q    <= b_blk_q;
      c_parcel_q <= scan_parcels;
    end
    if (b_to_c && b_mark_q.replay) begin
      c_strad_upper_q <= b_rep_parcels_q[Parcels];
    end else if (strad_check) begin
      c_strad_upper_q <= rsp_head.parcels[0];
    end
  end

  // Redirect payload, the return target replaced once the return stack gives it
  always_ff @(posedge clk_i) begin
    if (c_valid_q && c_redir_q == REDIR_LOAD) begin
      redir_q <= '0;
      redir_q.id <= c_id_q;
      redir_q.off <= c_named_off_q;
      redir_q.rvc <= c_rule_q == RULE_EMPTY ||
          (c_rule_q != RULE_INCOMPLETE && c_rule_q != RULE_UNKEPT && check_rvc);
      redir_q.kind <= c_rule_q == RULE_INCOMPLETE || c_rule_q == RULE_EMPTY ||
          c_rule_q == RULE_UNKEPT ? BR_NONE : check_kind;
      redir_q.taken <= c_rule_q == RULE_JAL || c_rule_q == RULE_RET;
      redir_q.cut_before <= c_rule_q == RULE_INCOMPLETE || c_rule_q == RULE_EMPTY ||
          c_rule_q == RULE_UNKEPT;
      redir_q.target <= named_pc + named_add;
      redir_q.cause <= CAUSE_BRANCH;
    end else if (c_valid_q && c_redir_q == REDIR_RAS) begin
      redir_q.target <= ras_restore_pc_i;
    end
  end

  // Decode redirect and training outputs

  assign dec_redir_valid_o = c_valid_q && c_redir_q == REDIR_RAISE;
  assign dec_redir_o = redir_q;
  assign dec_redir_ras_o = dec_redir_valid_o && c_rule_q == RULE_RET;

  always_comb begin
    upd_o = '0;
    upd_o.src = UPD_DECODE;
    upd_o.start = c_blk_q.start;
    upd_o.ctx = c_blk_q.ctx;
    upd_o.slot = c_blk_q.slot;
    upd_o.new_valid = 1'b1;
    upd_o.new_pos = redir_q.off;
    upd_o.new_kind = redir_q.kind;
    upd_o.new_rvc = redir_q.rvc;
    upd_o.new_target = c_rule_q == RULE_RET ? ras_restore_pc_i : redir_q.target;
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
  ReplayNoWait_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_valid_q && c_replay_q |-> !c_strad_wait_q);
  ReplayUnchecked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_to_c && b_mark_q.replay && rep_served_i |-> !scan_named && !scan_fault_kept);
  // A flush that keeps an arriving response keeps every queued one
  RspFlushKeepsQueue_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push && flush_valid |-> rsp_count_d == rsp_count_q + rsp_count_t'(1));
  StradNextResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      strad_check |-> rsp_head_id == c_id_q + ftq_id_t'(1));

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

  // A back-end redirect names only delivered instructions of the block in delivery
  parcel_mask_t below_cut;
  assign below_cut = (parcel_mask_t'(1) << flush_i.cut) - parcel_mask_t'(1);
  BackendCutDelivered_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i.valid && flush_i.src == SRC_BACKEND && c_valid_q && flush_i.id == c_id_q &&
      !flush_i.whole |-> (c_rem_q & below_cut) == '0);

  // Nothing younger than a delivered fault is taken while it stands
  FaultHoldLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_hold_q && c_valid_q |-> !younger(
      c_id_q, fault_id_q
  ));

  // Lanes
  LanesContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o & (out_valid_o + PredecWidth'(1))) == '0);
  NoTransferInFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> !out_fire);
  LanesHold_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o[0] && !out_ready_i && !flush_i.valid |=>
      out_valid_o[0] && out_o[0] == $past(
      out_o[0]
  ));
  NamedLast_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_valid_q && c_named_q && c_rule_q != RULE_INCOMPLETE && c_rule_q != RULE_EMPTY |->
      last_off == c_named_off_q);
`endif

endmodule
