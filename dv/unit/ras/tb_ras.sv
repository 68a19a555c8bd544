// Return stack and history restore testbench

module tb_ras;
  import ol_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MaxReports = 8;
  localparam int unsigned ModelBits = 1024;

  // Random profiles, in percent per cycle
  typedef struct {
    string name;
    int unsigned s1;
    int unsigned redirect;
    int unsigned s4;
    int unsigned s3;
    int unsigned retire;
    int unsigned whole;
    int unsigned push;
    int unsigned pop;
    int unsigned poppush;
    int unsigned ctx;
    int unsigned enable_off;
    int unsigned clear;
    int unsigned same_retire;
  } profile_t;

  localparam int unsigned Profiles = 6;
  profile_t profiles[Profiles];

  initial begin
    profiles[0] = '{"mixed", 70, 4, 4, 6, 50, 10, 25, 20, 5, 1, 1, 0, 20};
    profiles[1] = '{"deep recursion", 80, 2, 2, 3, 45, 5, 45, 40, 5, 0, 0, 0, 10};
    profiles[2] = '{"redirect storm", 80, 30, 8, 10, 30, 10, 30, 30, 10, 1, 1, 0, 40};
    profiles[3] = '{"contexts and enables", 70, 5, 4, 6, 50, 10, 30, 25, 10, 10, 15, 0, 20};
    profiles[4] = '{"clears", 70, 6, 4, 6, 50, 10, 30, 25, 10, 2, 2, 2, 20};
    profiles[5] = '{"full queue", 90, 3, 3, 5, 15, 5, 30, 30, 5, 1, 1, 0, 20};
  end

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Stimulus
  logic enable;
  logic ras_clear;
  logic hist_clear;
  ctx_id_t ctx;
  logic s3_valid;
  ftq_id_t s3_id;
  ras_op_t s3_op;
  pc_t s3_push;
  ol_flush_t flush;
  logic backend_valid;
  ol_redirect_t backend_redir;
  logic decode_valid;
  ol_redirect_t decode_redir;
  ol_flush_t ovr_s4;
  ol_flush_t ovr_s3;
  ol_flush_t redir_flush;
  logic retire_valid;
  ftq_id_t retire_id;
  logic push_valid;
  ftq_id_t push_id;
  logic [1:0] push_cnt;
  logic [1:0] push_bits;
  logic path_push;
  logic [1:0] path_bits;
  ol_ckpt_t stage_ckpt;
  logic redir_read_valid;
  ftq_id_t redir_read_id;

  // Responses
  pc_t top;
  ras_ptr_t top_ptr;
  pc_t top_value;
  ctx_id_t top_ctx;
  pc_t below;
  pc_t deep;
  pc_t restore_pc;
  ol_ckpt_t hist_cur;
  logic [GhistUsedBits-1:0] ghist;

  ol_ras u_ras (
      .clk_i          (clk),
      .clk_en_i       (1'b1),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .clear_i        (ras_clear),
      .ctx_i          (ctx),
      .reclaim_i      (1'b0),
      .reclaim_ctx_i  ('0),
      .top_o          (top),
      .top_ptr_o      (top_ptr),
      .top_value_o    (top_value),
      .top_ctx_o      (top_ctx),
      .below_o        (below),
      .deep_o         (deep),
      .s3_valid_i     (s3_valid),
      .s3_id_i        (s3_id),
      .s3_op_i        (s3_op),
      .s3_push_i      (s3_push),
      .backend_valid_i(backend_valid),
      .backend_redir_i(backend_redir),
      .decode_valid_i (decode_valid),
      .decode_redir_i (decode_redir),
      .ovr_s4_i       (ovr_s4),
      .flush_i        (flush),
      .restore_pc_o   (restore_pc),
      .retire_valid_i (retire_valid),
      .retire_id_i    (retire_id)
  );

  // The history takes the redirect flush and the S3 override apart, as the queue and the
  // prediction pipeline offer them
  assign redir_flush = flush.valid && (flush.src == SRC_BACKEND || flush.src == SRC_DECODE) ?
      flush : '0;
  assign ovr_s3 = flush.valid && flush.src == SRC_S3 ? flush : '0;

  ol_hist u_hist (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (hist_clear),
      .cur_o             (hist_cur),
      .ghist_o           (ghist),
      .push_valid_i      (push_valid),
      .push_id_i         (push_id),
      .push_cnt_i        (push_cnt),
      .push_bits_i       (push_bits),
      .path_push_i       (path_push),
      .path_bits_i       (path_bits),
      .redir_read_valid_i(redir_read_valid),
      .redir_read_id_i   (redir_read_id),
      .redir_flush_i     (redir_flush),
      .ovr_s4_i          (ovr_s4),
      .ovr_s3_i          (ovr_s3),
      .flush_i           (flush),
      .stage_ckpt_i      (stage_ckpt)
  );

  // Random numbers (xorshift64*)
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545F4914F6CDD1D;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'((rand64() >> 16) % longint'(limit));
  endfunction

  function automatic logic chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Return-stack model: a full copy of the stack values per block
  typedef logic [$bits(pc_t)+CtxIdBits-1:0] entry_t;
  typedef struct packed {
    logic [RasEntries-1:0][$bits(entry_t)-1:0] values;
    ras_ptr_t ptr;
  } ras_state_t;

  // History model: a plain bit list, newest bit at index 0
  typedef struct packed {
    logic [ModelBits-1:0] bits;
    ghist_ptr_t head;
    path_t path;
  } hist_state_t;

  ras_state_t ras_model;
  hist_state_t hist_model;

  // Blocks in flight, oldest first
  ftq_id_t live[$];
  ftq_id_t next_id;
  int unsigned stage[FtqEntries];
  ras_state_t block_ras[FtqEntries];
  logic block_ras_valid[FtqEntries];
  hist_state_t block_hist[FtqEntries];
  ol_ckpt_t block_ckpt[FtqEntries];
  ctx_id_t block_ctx[FtqEntries];

  // Checks of the cycle
  int unsigned checks;
  int unsigned count_flush[4];
  int unsigned count_whole;
  int unsigned count_same_retire;
  int unsigned count_restore;
  int unsigned count_back_to_back;
  int unsigned count_full;
  int unsigned count_ras_clear;
  int unsigned count_hist_clear;
  logic trace = 1'b0;
  int unsigned errors;
  logic skip_next;
  logic restore_check;
  entry_t restore_expect;

  function automatic ftq_idx_t idx_of(ftq_id_t id);
    return id[FtqIdxBits-1:0];
  endfunction

  function automatic pc_t visible(entry_t entry, ctx_id_t current);
    return entry[CtxIdBits-1:0] == current ? entry[$bits(entry_t)-1:CtxIdBits] : '0;
  endfunction

  function automatic ras_state_t ras_apply(ras_state_t state, ras_op_t op, entry_t entry);
    ras_state_t next;
    next = state;
    case (op)
      RAS_PUSH: begin
        next.ptr = state.ptr + 1'b1;
        next.values[next.ptr] = entry;
      end
      RAS_POP: next.ptr = state.ptr - 1'b1;
      RAS_POPPUSH: next.values[state.ptr] = entry;
      default: ;
    endcase
    return next;
  endfunction

  function automatic hist_state_t hist_apply(hist_state_t state, logic [1:0] cnt, logic [1:0] bits,
                                             logic do_path, logic [1:0] pbits);
    hist_state_t next;
    next = state;
    for (int p = 0; p < int'(cnt); p++) begin
      next.bits = {next.bits[ModelBits-2:0], bits[p]};
      next.head = next.head + 1'b1;
    end
    if (do_path) begin
      next.path = {next.path[PathBits-3:0], pbits};
    end
    return next;
  endfunction

  // Fold by the definition: bit j is the XOR of h[k] for k < length and k mod width = j
  function automatic logic [TageTagMax-1:0] fold_of(logic [ModelBits-1:0] bits, int unsigned length,
                                                    int unsigned width);
    logic [TageTagMax-1:0] fold;
    fold = '0;
    for (int unsigned k = 0; k < length; k++) begin
      fold[k%width] ^= bits[k];
    end
    return fold;
  endfunction

  task automatic report(string what, logic [127:0] got, logic [127:0] want);
    errors++;
    if (errors <= MaxReports) begin
      $display("  mismatch at %0t: %s got %0h expected %0h", $time, what, got, want);
    end
  endtask

  task automatic check(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      report(what, got, want);
    end
  endtask

  // Compare the unit outputs with the model
  task automatic check_outputs();
    entry_t   top_entry;
    ras_ptr_t below_ptr;
    ras_ptr_t deep_ptr;
    if (restore_check) begin
      count_restore++;
      check("restore_pc", 128'(restore_pc), 128'(visible(restore_expect, ctx)));
    end
    if (skip_next) begin
      return;
    end
    top_entry = ras_model.values[ras_model.ptr];
    check("top_ptr", 128'(top_ptr), 128'(ras_model.ptr));
    check("top", 128'(top), 128'(visible(top_entry, ctx)));
    check("top_value", 128'(top_value), 128'(top_entry[$bits(entry_t)-1:CtxIdBits]));
    // A cleared value keeps no defined context ID, and reads as zero in every context
    if (top_entry[$bits(entry_t)-1:CtxIdBits] != '0) begin
      check("top_ctx", 128'(top_ctx), 128'(top_entry[CtxIdBits-1:0]));
    end
    below_ptr = ras_model.ptr - ras_ptr_t'(1);
    deep_ptr  = ras_model.ptr - ras_ptr_t'(2);
    check("below", 128'(below), 128'(visible(ras_model.values[below_ptr], ctx)));
    check("deep", 128'(deep), 128'(visible(ras_model.values[deep_ptr], ctx)));
    check("head", 128'(hist_cur.head), 128'(hist_model.head));
    check("path", 128'(hist_cur.path), 128'(hist_model.path));
    for (int t = 0; t < TageTables; t++) begin
      check($sformatf("tage_idx[%0d]", t), 128'(hist_cur.tage_idx[t]), 128'(fold_of(
            hist_model.bits, TageHistLen[t], TageIdxBits)));
      check($sformatf("tage_tag_a[%0d]", t), 128'(hist_cur.tage_tag_a[t]), 128'(fold_of(
            hist_model.bits, TageHistLen[t], TageTagBits[t])));
      check($sformatf("tage_tag_b[%0d]", t), 128'(hist_cur.tage_tag_b[t]), 128'(fold_of(
            hist_model.bits, TageHistLen[t], TageTagBits[t] - 1)));
    end
    for (int t = 0; t < IttageTables; t++) begin
      check($sformatf("itt_idx[%0d]", t), 128'(hist_cur.itt_idx[t]), 128'(fold_of(
            hist_model.bits, IttageHistLen[t], IttageIdxBits)));
      check($sformatf("itt_tag[%0d]", t), 128'(hist_cur.itt_tag[t]), 128'(fold_of(
            hist_model.bits, IttageHistLen[t], IttageTagBits)));
    end
    check("ghist[127:0]", 128'(ghist[127:0]), 128'(hist_model.bits[127:0]));
    check("ghist[255:128]", 128'(ghist[255:128]), 128'(hist_model.bits[255:128]));
  endtask

  task automatic idle_inputs();
    ras_clear = 1'b0;
    hist_clear = 1'b0;
    s3_valid = 1'b0;
    s3_id = '0;
    s3_op = RAS_NONE;
    s3_push = '0;
    flush = '0;
    backend_valid = 1'b0;
    backend_redir = '0;
    decode_valid = 1'b0;
    decode_redir = '0;
    ovr_s4 = '0;
    retire_valid = 1'b0;
    retire_id = '0;
    push_valid = 1'b0;
    push_id = '0;
    push_cnt = '0;
    push_bits = '0;
    path_push = 1'b0;
    path_bits = '0;
    stage_ckpt = '0;
    redir_read_valid = 1'b0;
    redir_read_id = '0;
  endtask

  function automatic ras_op_t random_op(profile_t prof);
    int unsigned roll;
    roll = rand_below(100);
    if (roll < prof.push) return RAS_PUSH;
    if (roll < prof.push + prof.pop) return RAS_POP;
    if (roll < prof.push + prof.pop + prof.poppush) return RAS_POPPUSH;
    return RAS_NONE;
  endfunction

  function automatic pc_t random_pc();
    return pc_t'(rand64());
  endfunction

  // Build a redirect whose return-stack operation and cut are those of a flush
  function automatic ol_redirect_t redirect_of(ol_flush_t f);
    ol_redirect_t redir;
    redir = '0;
    redir.id = f.id;
    redir.off = parcel_t'(1 + rand_below(BlockParcels - 1));
    redir.kind = BR_COND;
    redir.taken = chance(50);
    if (f.whole) begin
      redir.cut_before = 1'b1;
      redir.off = '0;
    end else begin
      case (f.ras_op)
        RAS_PUSH: begin
          redir.kind  = chance(50) ? BR_CALL : BR_ICALL;
          redir.taken = 1'b1;
        end
        RAS_POP: begin
          redir.kind  = BR_RET;
          redir.taken = 1'b1;
        end
        RAS_POPPUSH: begin
          redir.kind  = BR_RETCALL;
          redir.taken = 1'b1;
        end
        default: begin
          // A call not taken or cut before pushes nothing
          if (chance(30)) begin
            redir.kind = BR_CALL;
            redir.cut_before = redir.taken;
          end
        end
      endcase
    end
    return redir;
  endfunction

  // Find a block of a given stage
  function automatic int find_stage(int unsigned want);
    foreach (live[i]) begin
      if (stage[idx_of(live[i])] == want) return i;
    end
    return -1;
  endfunction

  // Run one seed and return its error count
  // A sparse run shows the S3 operation only when there is one, as the prediction pipeline does
  task automatic run(int unsigned number, profile_t prof, longint unsigned seed, logic sparse);
    int s3_pos;
    int s4_pos;
    int final_count;
    int target_pos;
    ftq_id_t target;
    ftq_idx_t tidx;
    logic is_redirect;
    logic is_override;
    logic whole;
    ras_state_t ras_base;
    hist_state_t hist_base;
    ras_op_t op;
    logic redirect_last;
    logic oldest_final;
    logic same_block;
    logic draining;
    logic drain_clear;
    logic drain_ctx;
    logic drain_ras;
    string mode;
    logic s1_allowed;
    logic s3_block;
    ol_ckpt_t s1_ckpt;
    logic plan_valid;
    ftq_id_t plan_id;
    int keep_count;
    int first_kept;
    int candidates[$];

    rng_state = seed;
    checks = 0;
    errors = 0;
    count_flush = '{0, 0, 0, 0};
    count_whole = 0;
    count_same_retire = 0;
    count_restore = 0;
    count_back_to_back = 0;
    count_full = 0;
    count_ras_clear = 0;
    count_hist_clear = 0;

    // Reset in the middle of whatever the previous run left
    rst_n = 1'b0;
    idle_inputs();
    enable = 1'b1;
    ctx = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    ras_model = '0;
    hist_model = '0;
    live.delete();
    next_id = '0;
    skip_next = 1'b0;
    restore_check = 1'b0;
    redirect_last = 1'b0;
    plan_valid = 1'b0;
    plan_id = '0;
    draining = 1'b0;
    drain_clear = 1'b0;
    drain_ctx = 1'b0;
    drain_ras = 1'b0;
    for (int i = 0; i < FtqEntries; i++) begin
      stage[i] = 0;
      block_ras_valid[i] = 1'b0;
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Compare with idle inputs, because the trace history follows a flush of the cycle
      idle_inputs();
      #1;
      check_outputs();
      restore_check = 1'b0;
      skip_next = 1'b0;

      // Occasional controls
      // A sparse run changes the context only with no block in flight, as a trap would, because
      // a block that passed S3 without an operation has no record of its context.
      if (chance(prof.ctx)) begin
        if (sparse) begin
          drain_ctx = 1'b1;
        end else begin
          ctx = ctx_id_t'(rand_below(3));
        end
      end
      if (chance(prof.enable_off)) enable = !enable;
      if (!enable && chance(10)) enable = 1'b1;

      // Pick at most one flush, oldest source first
      s3_block = 1'b0;
      s3_pos = find_stage(3);
      s4_pos = find_stage(4);
      final_count = 0;
      foreach (live[i]) if (stage[idx_of(live[i])] == 5) final_count++;
      is_redirect = 1'b0;
      is_override = 1'b0;
      target_pos  = -1;
      // A back-end redirect announced last cycle is broadcast now
      if (plan_valid) begin
        foreach (live[i]) if (live[i] == plan_id) target_pos = i;
        if (target_pos < 0) report("announced redirect names a live block", 0, 1);
        is_redirect = 1'b1;
      end else if (final_count > 0 && chance(prof.redirect)) begin
        target_pos  = rand_below(final_count);
        is_redirect = 1'b1;
      end else if (s4_pos >= 0 && chance(prof.s4)) begin
        target_pos  = s4_pos;
        is_override = 1'b1;
      end else if (s3_pos >= 0 && chance(prof.s3)) begin
        target_pos  = s3_pos;
        is_override = 1'b1;
      end

      if (target_pos >= 0) begin
        target = live[target_pos];
        tidx = idx_of(target);
        whole = is_redirect && chance(prof.whole);
        flush.valid = 1'b1;
        if (is_redirect) begin
          flush.src = plan_valid ? SRC_BACKEND : SRC_DECODE;
        end else begin
          flush.src  = stage[tidx] == 4 ? SRC_S4 : SRC_S3;
          stage_ckpt = block_ckpt[tidx];
        end
        flush.id = target;
        flush.whole = whole;
        flush.hist_cnt = 2'(rand_below(3));
        flush.hist_bits = 2'(rand_below(4));
        flush.path_push = chance(50);
        flush.path_bits = 2'(rand_below(4));
        flush.ras_op = random_op(prof);
        flush.ras_push = random_pc();

        // Drive each source as the prediction pipeline and the queue do
        // The return stack takes the redirects and the S4 request from their sources, and treats
        // an S3 override as the S3 operation of its block.
        if (is_redirect && plan_valid) begin
          backend_valid = 1'b1;
          backend_redir = redirect_of(flush);
        end else if (is_redirect) begin
          decode_valid = 1'b1;
          decode_redir = redirect_of(flush);
        end else if (flush.src == SRC_S4) begin
          ovr_s4 = flush;
        end
        if (flush.src == SRC_S3) begin
          s3_valid = !sparse || flush.ras_op != RAS_NONE;
          s3_id = flush.id;
          s3_op = flush.ras_op;
          s3_push = flush.ras_push;
        end else if (s3_pos >= 0 && chance(50)) begin
          // A block in S3 may still show its operation when an older source flushes
          s3_valid = 1'b1;
          s3_id = live[s3_pos];
          s3_op = random_op(prof);
          s3_push = random_pc();
        end

        // Offer the outranked sources too
        if (is_redirect && s4_pos >= 0 && chance(50)) begin
          ovr_s4.valid = 1'b1;
          ovr_s4.src = SRC_S4;
          ovr_s4.id = live[s4_pos];
          ovr_s4.ras_op = random_op(prof);
          ovr_s4.ras_push = random_pc();
        end
        if (backend_valid && final_count > 0 && chance(30)) begin
          decode_valid = 1'b1;
          decode_redir = redirect_of(flush);
          decode_redir.id = live[rand_below(final_count)];
        end
      end else if (s3_pos >= 0) begin
        s3_block = 1'b1;
        s3_id = live[s3_pos];
        s3_op = random_op(prof);
        s3_push = random_pc();
        s3_valid = !sparse || s3_op != RAS_NONE;
      end

      // Retire the oldest final block, sometimes the redirected one
      oldest_final = live.size() > 0 && stage[idx_of(live[0])] == 5;
      same_block = flush.valid && live.size() > 0 && flush.id == live[0];
      draining = drain_clear || drain_ctx || drain_ras;
      if (oldest_final && (draining || chance(prof.retire))) begin
        if (!same_block || (!flush.whole && chance(prof.same_retire))) begin
          retire_valid = 1'b1;
          retire_id = live[0];
        end
      end

      // Clear the return stack at any time, and the history once every block has left
      // A sparse run clears the return stack only with no block in flight too, because a block
      // that passed S3 without an operation before the clear takes the pointer after the clear.
      if (chance(prof.clear)) begin
        if (sparse) begin
          drain_ras = 1'b1;
        end else begin
          ras_clear = 1'b1;
        end
      end
      if (prof.clear > 0 && chance(prof.clear)) begin
        drain_clear = 1'b1;
      end
      if (live.size() == 0 && !flush.valid) begin
        hist_clear = drain_clear;
        ras_clear  = ras_clear || drain_ras;
        if (drain_ctx) begin
          ctx = ctx_id_t'(rand_below(3));
        end
        drain_clear = 1'b0;
        drain_ctx   = 1'b0;
        drain_ras   = 1'b0;
      end
      draining = drain_clear || drain_ctx || drain_ras;

      // S1 fires outside flush cycles and the cycle after a decode redirect
      s1_allowed = !flush.valid && !redirect_last && !draining && !hist_clear &&
          live.size() < FtqEntries;
      if (s1_allowed && (cycle == 0 || chance(prof.s1))) begin
        push_valid = 1'b1;
        push_id = next_id;
        push_cnt = 2'(rand_below(3));
        push_bits = 2'(rand_below(4));
        path_push = chance(50);
        path_bits = 2'(rand_below(4));
        s1_ckpt = hist_cur;
      end

      // Announce a back-end redirect for the next cycle on a final block that survives this one
      keep_count = live.size();
      if (flush.valid) begin
        foreach (live[i]) if (live[i] == flush.id) keep_count = flush.whole ? i : i + 1;
      end
      first_kept = retire_valid ? 1 : 0;
      candidates.delete();
      for (int i = first_kept; i < keep_count; i++) begin
        if (stage[idx_of(live[i])] == 5) candidates.push_back(i);
      end
      plan_valid = candidates.size() > 0 && chance(prof.redirect / 2);
      if (plan_valid) begin
        plan_id = live[candidates[rand_below(candidates.size())]];
        redir_read_valid = 1'b1;
        redir_read_id = plan_id;
      end

      if (trace) begin
        $display(
            "%0t c%0d live=%p | fl v%0d src%0d id%0h whole%0d op%0d | s3 v%0d id%0h op%0d | ret v%0d id%0h | s1 v%0d id%0h | en%0d clr%0d",
            $time, cycle, live, flush.valid, flush.src, flush.id, flush.whole, flush.ras_op,
            s3_valid, s3_id, s3_op, retire_valid, retire_id, push_valid, push_id, enable,
            ras_clear);
      end

      @(posedge clk);

      // Count the cases met
      if (flush.valid) begin
        count_flush[flush.src]++;
        if (flush.whole) count_whole++;
        if (retire_valid && retire_id == flush.id) count_same_retire++;
        if (redirect_last) count_back_to_back++;
      end
      if (live.size() == FtqEntries) count_full++;
      if (ras_clear) count_ras_clear++;
      if (hist_clear) count_hist_clear++;

      // Model the edge: flush first
      if (flush.valid) begin
        tidx = idx_of(flush.id);
        if (block_ras_valid[tidx]) begin
          ras_base = block_ras[tidx];
        end else begin
          if (flush.src != SRC_S3) begin
            report("return-stack copy of the flushed block", 0, 1);
          end
          ras_base = ras_model;
        end
        // Only a decode redirect takes its next address from the return stack
        restore_check = !flush.whole && flush.src == SRC_DECODE &&
            (flush.ras_op == RAS_POP || flush.ras_op == RAS_POPPUSH);
        restore_expect = ras_base.values[ras_base.ptr];
        op = enable && !flush.whole ? flush.ras_op : RAS_NONE;
        if (flush.src == SRC_S3) begin
          block_ctx[tidx] = ctx;
        end
        ras_model = ras_apply(ras_base, op, {flush.ras_push, block_ctx[tidx]});
        block_ras[tidx] = ras_base;
        block_ras_valid[tidx] = !flush.whole;

        hist_base = block_hist[tidx];
        if (!flush.whole) begin
          hist_model = hist_apply(hist_base, flush.hist_cnt, flush.hist_bits, flush.path_push,
                                  flush.path_bits);
        end else begin
          hist_model = hist_base;
        end

        // Remove the younger blocks, and the block itself when removed whole
        while (live.size() > 0 && live[live.size()-1] != flush.id) begin
          void'(live.pop_back());
        end
        if (flush.whole) begin
          void'(live.pop_back());
          next_id = flush.id;
        end else begin
          next_id = flush.id + 1'b1;
        end
      end else if (s3_block) begin
        tidx = idx_of(s3_id);
        block_ras[tidx] = ras_model;
        block_ras_valid[tidx] = 1'b1;
        op = enable ? s3_op : RAS_NONE;
        block_ctx[tidx] = ctx;
        ras_model = ras_apply(ras_model, op, {s3_push, ctx});
      end

      // S1 allocation
      if (push_valid) begin
        tidx = idx_of(push_id);
        block_hist[tidx] = hist_model;
        block_ras_valid[tidx] = 1'b0;
        block_ckpt[tidx] = s1_ckpt;
        stage[tidx] = 1;
        live.push_back(push_id);
        next_id = push_id + 1'b1;
        hist_model = hist_apply(hist_model, push_cnt, push_bits, path_push, path_bits);
      end

      // Retire
      if (retire_valid) begin
        void'(live.pop_front());
      end

      // Clears keep the pointers recorded for the blocks in flight and zero their values
      if (ras_clear) begin
        ras_model = '0;
        for (int i = 0; i < FtqEntries; i++) block_ras[i].values = '0;
        restore_check = 1'b0;
      end
      if (hist_clear) begin
        hist_model = '0;
      end

      // Advance the pipeline
      foreach (live[i]) begin
        tidx = idx_of(live[i]);
        if (stage[tidx] < 5) stage[tidx]++;
      end

      // A back-end redirect restores in its own cycle, and a decode redirect in the next
      redirect_last = flush.valid && flush.src == SRC_DECODE;
      skip_next = redirect_last;

      @(negedge clk);
    end

    mode = "every";
    if (sparse) begin
      mode = "sparse";
    end
    $display("run %0d (%s, %s S3, seed %0h): %0d cycles, %0d checks, %0d errors", number,
             prof.name, mode, seed, Cycles, checks, errors);
    $display("  flushes: %0d back end, %0d decode, %0d S4, %0d S3, %0d whole, %0d back to back",
             count_flush[SRC_BACKEND], count_flush[SRC_DECODE], count_flush[SRC_S4],
             count_flush[SRC_S3], count_whole, count_back_to_back);
    $display(
        "  %0d retires with a redirect of the same block, %0d restore targets, %0d full cycles",
        count_same_retire, count_restore, count_full);
    $display("  %0d return-stack clears, %0d history clears", count_ras_clear, count_hist_clear);
  endtask

  // Fixed seeds, two per profile, the second with sparse S3 operations
  initial begin
    int unsigned passed;
    int unsigned failed;
    int unsigned number;
    passed = 0;
    failed = 0;
    trace = $test$plusargs("trace");
    number = 0;
    rst_n = 1'b0;
    enable = 1'b1;
    ctx = '0;
    idle_inputs();
    @(negedge clk);
    for (int p = 0; p < Profiles; p++) begin
      for (int s = 0; s < 2; s++) begin
        run(number, profiles[p], 64'h9E3779B97F4A7C15 * (longint'(number) + 64'd1), s == 1);
        if (errors == 0) begin
          passed++;
        end else begin
          failed++;
        end
        number++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "return stack and history test failed");
    end
    $finish;
  end

endmodule
