// Loop predictor and corrector testbench

module tb_sc_loop;
  import ol_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MaxReports = 8;
  localparam int unsigned MaxPcs = 64;
  localparam int unsigned ReadPcs = 8;
  localparam int unsigned StageFinal = 5;
  localparam loop_count_t CountMax = '1;
  localparam int unsigned ShortTrip = 3;
  localparam int unsigned ShortExits = 6;
  localparam int unsigned LongTrip = 1100;

  // Random profiles, in percent per cycle unless named per mille
  typedef struct {
    string name;
    int unsigned pcs;
    int unsigned launch;
    int unsigned s3_override;
    int unsigned s4_override;
    int unsigned resolve;
    int unsigned trap;
    int unsigned retire;
    int unsigned endless_share;
    int unsigned loop_toggle_permille;
    int unsigned clear_permille;
    int unsigned sc_read;
    int unsigned sc_train;
    int unsigned sc_toggle_permille;
    int unsigned sweep_permille;
  } profile_t;

  localparam int unsigned Profiles = 6;
  profile_t profiles[Profiles];

  initial begin
    profiles[0] = '{"few loops", 6, 70, 4, 4, 30, 1, 60, 0, 0, 0, 50, 30, 0, 0};
    profiles[1] = '{"override storm", 8, 80, 25, 25, 40, 5, 50, 0, 0, 0, 60, 40, 0, 1};
    profiles[2] = '{"table pressure", 64, 75, 5, 5, 30, 2, 60, 0, 0, 0, 40, 30, 0, 0};
    profiles[3] = '{"long loops", 4, 70, 3, 3, 30, 1, 80, 90, 0, 0, 50, 30, 0, 0};
    profiles[4] = '{"enables and clears", 10, 70, 6, 6, 30, 2, 55, 0, 4, 2, 60, 50, 5, 2};
    profiles[5] = '{"full queue", 12, 95, 5, 5, 25, 2, 12, 0, 0, 0, 50, 30, 0, 0};
  end

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Stimulus
  logic loop_enable;
  logic sc_enable;
  ol_sweep_t sweep;
  logic loop_clear;
  logic loop_rd_valid;
  pc_t loop_rd_pc;
  logic loop_s3_valid;
  ftq_id_t loop_s3_id;
  ol_pred_t loop_s3_pred;
  ol_flush_t flush;
  logic retire_valid;
  ftq_id_t retire_id;
  logic commit_upd_valid;
  ol_update_t commit_upd;
  logic sc_filter;
  logic sc_rd_valid;
  logic sc_rd_filtered;
  pc_t sc_rd_pc;
  ol_sc_upd_req_t sc_req;

  // Responses
  ol_loop_rsp_t loop_rsp;
  sc_line_t sc_rdata;
  sc_thr_t sc_thr;
  ol_sc_upd_rsp_t sc_rsp;
  loop_count_t [LoopEntries-1:0] loop_spec;
  logic sc_wr_valid;
  sram_row_t sc_wr_row;
  sc_line_t sc_wr_data;
  logic loop_read;
  logic [LoopIdxBits:0] loop_write_count;
  logic sc_read;
  logic sc_write;

  ol_sc_loop u_sc_loop (
      .clk_i             (clk),
      .loop_clk_en_i     (1'b1),
      .sc_clk_en_i       (1'b1),
      .rst_ni            (rst_n),
      .loop_enable_i     (loop_enable),
      .sc_enable_i       (sc_enable),
      .sc_filter_i       (sc_filter),
      .sweep_i           (sweep),
      .loop_clear_i      (loop_clear),
      .sc_clear_i        (1'b0),
      .loop_rd_valid_i   (loop_rd_valid),
      .loop_rd_pc_i      (loop_rd_pc),
      .loop_rsp_o        (loop_rsp),
      .loop_s3_valid_i   (loop_s3_valid),
      .loop_s3_id_i      (loop_s3_id),
      .loop_s3_pred_i    (loop_s3_pred),
      .flush_i           (flush),
      .retire_valid_i    (retire_valid),
      .retire_id_i       (retire_id),
      .commit_upd_valid_i(commit_upd_valid),
      .commit_upd_i      (commit_upd),
      .sc_rd_valid_i     (sc_rd_valid),
      .sc_rd_filtered_i  (sc_rd_filtered),
      .sc_rd_pc_i        (sc_rd_pc),
      .sc_rdata_o        (sc_rdata),
      .sc_thr_o          (sc_thr),
      .sc_upd_req_i      (sc_req),
      .sc_upd_rsp_o      (sc_rsp),
      .loop_spec_o       (loop_spec),
      .sc_wr_valid_o     (sc_wr_valid),
      .sc_wr_row_o       (sc_wr_row),
      .sc_wr_data_o      (sc_wr_data),
      .loop_read_o       (loop_read),
      .loop_write_count_o(loop_write_count),
      .sc_read_o         (sc_read),
      .sc_write_o        (sc_write)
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

  function automatic logic chance_permille(int unsigned permille);
    return rand_below(1000) < permille;
  endfunction

  function automatic ftq_idx_t idx_of(ftq_id_t id);
    return id[FtqIdxBits-1:0];
  endfunction

  // Program of block starts, their slots and a loop behaviour per start
  pc_t pool_start[MaxPcs];
  blk_desc_t pool_desc[MaxPcs];
  logic pool_has_loop[MaxPcs];
  logic pool_loop_slot[MaxPcs];
  logic pool_cont[MaxPcs];
  int unsigned pool_trip[MaxPcs];
  int unsigned pool_count[MaxPcs];
  int unsigned pool_size;
  int unsigned pool_exits;
  pc_t read_pcs[ReadPcs];

  // Blocks in flight, oldest first
  typedef struct packed {
    logic [5:0]  pc_sel;
    logic [2:0]  stage;
    ol_pred_t    pred;
    logic [1:0]  guess;
    logic        hit;
    loop_idx_t   idx;
    logic        slot;
    logic        matched;
    parcel_t     pos;
    logic        conds_before;
    loop_count_t count_before;
    logic        kept;
    loop_count_t count_after;
    logic        used;
    loop_count_t rsp_iter;
    logic [1:0]  actual;
    logic [1:0]  exec;
    logic        pending;
    logic        pend_slot;
    ol_sc_meta_t sc;
  } block_t;

  block_t blocks[FtqEntries];
  ftq_id_t live[$];
  ftq_id_t next_id;

  // Loop model
  loop_entry_t tbl[LoopEntries];
  logic look_valid;
  logic look_hit;
  loop_idx_t look_idx;
  logic look_slot;

  // Corrector model
  sc_line_t sc_mem[SramRows];
  logic sc_known[SramRows];
  sc_thr_t thr;
  logic last_pred_read;
  logic last_read;
  logic last_known;
  sram_row_t last_row;
  sc_line_t last_data;
  logic req_pending;
  int unsigned sweep_left;
  ol_struct_mask_t sweep_mask;
  logic sweep_ctx_only;

  // Checks and counts of the run
  int unsigned checks;
  int unsigned errors;
  int unsigned count_retire;
  int unsigned count_records;
  int unsigned count_rewrites;
  int unsigned count_gained;
  int unsigned count_new_branch;
  int unsigned count_lost;
  int unsigned count_flush[4];
  int unsigned count_whole;
  int unsigned count_confident;
  int unsigned count_exit_pred;
  int unsigned count_alloc;
  int unsigned count_age;
  int unsigned count_invalidate;
  int unsigned count_stale;
  int unsigned count_clear;
  int unsigned count_forward;
  int unsigned count_train_read;
  int unsigned count_filtered_made;
  int unsigned count_filtered_skipped;
  int unsigned count_filtered_writes;
  int unsigned count_filtered_bumped;
  int unsigned count_filtered_yielded;
  int unsigned count_thr_moves;
  int unsigned count_sweeps;
  int unsigned count_full;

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

  // Build a random program
  task automatic make_pool(profile_t prof);
    int unsigned roll;
    int unsigned first;
    int unsigned second;
    int unsigned trips  [10] = '{0, 1, 2, 3, 4, 7, 12, 30, 100, 300};
    pool_size = prof.pcs;
    for (int p = 0; p < int'(pool_size); p++) begin
      blk_desc_t desc;
      desc = '0;
      desc.len = blk_len_t'(BlockParcels);
      roll = rand_below(100);
      first = rand_below(9);
      second = first + 2 + rand_below(5);
      if (roll < 90) begin
        desc.slot[0].valid = 1'b1;
        desc.slot[0].pos = parcel_t'(first);
        desc.slot[0].kind = roll < 80 ? BR_COND : BR_JAL;
        desc.slot[0].rvc = chance(50);
        desc.slot[0].target = pc_t'(rand64());
      end
      if (roll < 55) begin
        desc.slot[1].valid = 1'b1;
        desc.slot[1].pos = parcel_t'(second);
        desc.slot[1].kind = chance(80) ? BR_COND : BR_JAL;
        desc.slot[1].rvc = chance(50);
        desc.slot[1].target = pc_t'(rand64());
      end
      pool_desc[p] = desc;
      pool_start[p] = pc_t'(rand64());
      pool_has_loop[p] = 1'b0;
      pool_loop_slot[p] = 1'b0;
      for (int s = 1; s >= 0; s--) begin
        if (desc.slot[s].valid && desc.slot[s].kind == BR_COND && (!pool_has_loop[p] || chance(
                50
            ))) begin
          pool_has_loop[p]  = 1'b1;
          pool_loop_slot[p] = 1'(s);
        end
      end
      pool_cont[p]  = chance(80);
      pool_trip[p]  = trips[rand_below(10)];
      pool_count[p] = 0;
    end
    if (prof.endless_share != 0) begin
      pool_desc[0] = '0;
      pool_desc[0].len = blk_len_t'(BlockParcels);
      pool_desc[0].slot[0] = '{valid: 1'b1, pos: 4'd6, kind: BR_COND, rvc: 1'b1, target: '0};
      pool_has_loop[0] = 1'b1;
      pool_loop_slot[0] = 1'b0;
      pool_cont[0] = 1'b1;
      pool_trip[0] = ShortTrip;
      pool_exits = 0;
    end
    for (int r = 0; r < ReadPcs; r++) begin
      read_pcs[r] = pc_t'(rand64());
    end
  endtask

  // Speculative count by the definition
  function automatic loop_count_t model_spec(int e);
    block_t b;
    for (int i = live.size() - 1; i >= 0; i--) begin
      b = blocks[idx_of(live[i])];
      if (b.matched && b.kept && int'(b.idx) == e) begin
        return b.count_after;
      end
    end
    return tbl[e].iter;
  endfunction

  // Keep or drop a record's slot for a block outcome
  function automatic block_t settle(block_t b, blk_len_t len, logic [1:0] cnt, logic [1:0] bits,
                                    logic dir);
    block_t next;
    next = b;
    next.kept = int'(b.pos) < int'(len) && int'(b.conds_before) < int'(cnt);
    if (bits[b.conds_before] == dir) begin
      next.count_after = b.count_before == CountMax ? CountMax : b.count_before + 1'b1;
    end else begin
      next.count_after = '0;
    end
    return next;
  endfunction

  function automatic int unsigned loop_next(int p, int unsigned count, logic outcome);
    return outcome == pool_cont[p] ? count + 1 : 0;
  endfunction

  // Find the actual outcomes of a block as it becomes final
  function automatic block_t finalize(block_t b, int position);
    block_t next;
    block_t older;
    blk_desc_t desc;
    int unsigned count;
    int p;
    next = b;
    p = int'(b.pc_sel);
    desc = pool_desc[p];
    count = pool_count[p];
    for (int i = 0; i < position; i++) begin
      older = blocks[idx_of(live[i])];
      if (int'(older.pc_sel) == p && pool_has_loop[p] && older.exec[pool_loop_slot[p]]) begin
        count = loop_next(p, count, older.actual[pool_loop_slot[p]]);
      end
    end
    for (int s = 0; s < 2; s++) begin
      next.actual[s] = desc.slot[s].kind != BR_COND || chance(30);
    end
    if (pool_has_loop[p]) begin
      next.actual[pool_loop_slot[p]] = count < pool_trip[p] ? pool_cont[p] : !pool_cont[p];
    end
    next.exec = '0;
    next.pending = 1'b0;
    next.pend_slot = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (!desc.slot[s].valid || int'(desc.slot[s].pos) >= int'(b.pred.len)) break;
      next.exec[s] = 1'b1;
      if (desc.slot[s].kind != BR_COND) break;
      if (next.actual[s] != b.pred.dir[s]) begin
        next.pending   = 1'b1;
        next.pend_slot = 1'(s);
        break;
      end
      if (next.actual[s]) break;
    end
    return next;
  endfunction

  task automatic idle_inputs();
    loop_clear = 1'b0;
    sweep = '0;
    loop_rd_valid = 1'b0;
    loop_rd_pc = '0;
    loop_s3_valid = 1'b0;
    loop_s3_id = '0;
    loop_s3_pred = '0;
    flush = '0;
    retire_valid = 1'b0;
    retire_id = '0;
    commit_upd_valid = 1'b0;
    commit_upd = '0;
    sc_filter = 1'b0;
    sc_rd_valid = 1'b0;
    sc_rd_filtered = 1'b0;
    sc_rd_pc = '0;
  endtask

  task automatic model_reset();
    live.delete();
    next_id = '0;
    for (int e = 0; e < LoopEntries; e++) tbl[e] = '0;
    for (int r = 0; r < SramRows; r++) sc_known[r] = 1'b0;
    look_valid = 1'b0;
    look_hit = 1'b0;
    look_idx = '0;
    look_slot = 1'b0;
    thr = sc_thr_t'(ScThrReset);
    last_pred_read = 1'b0;
    last_read = 1'b0;
    last_known = 1'b0;
    last_row = '0;
    last_data = '0;
    req_pending = 1'b0;
    sc_req = '0;
    sweep_left = SramRows;
    sweep_mask = '1;
    sweep_ctx_only = 1'b0;
    sweep = '0;
  endtask

  // Loop response to the lookup of last cycle, from the table at the start of this cycle
  function automatic ol_loop_rsp_t expected_rsp();
    ol_loop_rsp_t want;
    want = '0;
    if (look_valid && look_hit) begin
      want.hit = 1'b1;
      want.idx = look_idx;
      want.slot = look_slot;
      want.confident = tbl[look_idx].valid && tbl[look_idx].conf == 2'd3;
      want.iter = model_spec(int'(look_idx));
      want.dir = want.iter == tbl[look_idx].trip ? !tbl[look_idx].dir : tbl[look_idx].dir;
      want.trip = tbl[look_idx].trip;
    end
    return want;
  endfunction

  // Compare the registered outputs and the loop table with the model
  task automatic check_state();
    ol_loop_rsp_t want;
    want = expected_rsp();
    check("loop_rsp", 128'(loop_rsp), 128'(want));
    for (int e = 0; e < LoopEntries; e++) begin
      check($sformatf("loop_spec[%0d]", e), 128'(loop_spec[e]), 128'(model_spec(e)));
      check($sformatf("loop entry %0d", e), 128'(u_sc_loop.u_loop.table_q[e]), 128'(tbl[e]));
    end
    check("sc_thr", 128'(sc_thr), 128'(thr));
    check("sc rdata_valid", 128'(sc_rsp.rdata_valid), 128'(last_read));
    if (last_read) begin
      check("sc rdata_row", 128'(sc_rsp.rdata_row), 128'(last_row));
      if (last_known) begin
        check("sc rdata", 128'(sc_rsp.rdata), 128'(last_data));
      end
    end
    if (!last_pred_read) begin
      check("sc_rdata idle", 128'(sc_rdata), 128'(0));
    end else if (last_known) begin
      check("sc_rdata", 128'(sc_rdata), 128'(last_data));
    end
  endtask

  // Prediction of a block at S3, with the loop direction when the entry is confident
  function automatic ol_pred_t s3_prediction(inout block_t b, input ol_loop_rsp_t rsp);
    blk_desc_t desc;
    logic [1:0] dir;
    desc = pool_desc[b.pc_sel];
    dir = b.guess;
    b.used = 1'b0;
    if (rsp.hit && rsp.confident && desc.slot[rsp.slot].valid &&
        desc.slot[rsp.slot].kind == BR_COND) begin
      dir[rsp.slot] = rsp.dir;
      b.used = 1'b1;
    end
    for (int s = 0; s < 2; s++) begin
      if (!desc.slot[s].valid || desc.slot[s].kind != BR_COND) dir[s] = 1'b0;
    end
    return predict_block(pool_start[b.pc_sel], desc, dir, '0);
  endfunction

  // Flush fields of a redirect at one instruction of a final block
  function automatic ol_flush_t redirect_flush(ftq_id_t id, block_t b, parcel_t off, logic rvc,
                                               logic cond, logic taken, logic cut_before);
    ol_flush_t f;
    blk_desc_t desc;
    desc = pool_desc[b.pc_sel];
    f = '0;
    f.valid = 1'b1;
    f.src = chance(50) ? SRC_BACKEND : SRC_DECODE;
    f.id = id;
    f.cut = cut_before ? blk_len_t'(off) : blk_len_t'(off) + insn_parcels(rvc);
    f.whole = cut_before && off == '0;
    for (int s = 0; s < 2; s++) begin
      if (desc.slot[s].valid && desc.slot[s].kind == BR_COND && desc.slot[s].pos < off &&
          f.hist_cnt < 2'd2) begin
        f.hist_bits[f.hist_cnt[0]] = 1'b0;
        f.hist_cnt = f.hist_cnt + 2'd1;
      end
    end
    if (cond && !cut_before && f.hist_cnt < 2'd2) begin
      f.hist_bits[f.hist_cnt[0]] = taken;
      f.hist_cnt = f.hist_cnt + 2'd1;
    end
    return f;
  endfunction

  function automatic ol_flush_t override_flush(redirect_src_t src, ftq_id_t id, ol_pred_t pred);
    ol_flush_t f;
    f = '0;
    f.valid = 1'b1;
    f.src = src;
    f.id = id;
    f.cut = pred.len;
    f.hist_cnt = pred.hist_cnt;
    f.hist_bits = pred.hist_bits;
    f.path_push = pred.path_push;
    f.path_bits = pred.path_bits;
    f.next = pred.next;
    f.ras_op = pred.ras_op;
    f.ras_push = pred.ras_push;
    return f;
  endfunction

  // Tell whether a final block may be cut, which needs every older branch resolved
  function automatic logic can_cut(int position, int pend_pos);
    block_t b;
    b = blocks[idx_of(live[position])];
    return int'(b.stage) == StageFinal && !b.pending && (pend_pos < 0 || position < pend_pos);
  endfunction

  // Positions of the blocks in each stage
  function automatic int find_stage(int unsigned want);
    foreach (live[i]) begin
      if (int'(blocks[idx_of(live[i])].stage) == int'(want)) return i;
    end
    return -1;
  endfunction

  // Loop table after one commit update
  function automatic void train_table(ol_update_t upd, output int unsigned allocs,
                                      output int unsigned ages, output int unsigned invalidates);
    loop_tag_t key;
    int e;
    int s;
    logic o;
    int victim;
    allocs = 0;
    ages = 0;
    invalidates = 0;
    key = loop_tag_of(upd.start);
    if (upd.meta.loop.hit) begin
      e = int'(upd.meta.loop.idx);
      s = int'(upd.meta.loop.slot);
      if (upd.cond_valid[s] && tbl[e].valid && tbl[e].tag == key && int'(tbl[e].slot) == s) begin
        o = upd.cond_taken[s];
        if (o == tbl[e].dir) begin
          if (tbl[e].iter == CountMax) begin
            tbl[e].valid = 1'b0;
            invalidates  = 1;
          end else begin
            tbl[e].iter = tbl[e].iter + 1'b1;
          end
        end else begin
          if (tbl[e].iter == '0) begin
            tbl[e].valid = 1'b0;
            invalidates  = 1;
          end else if (tbl[e].iter == tbl[e].trip) begin
            if (tbl[e].conf != 2'd3) tbl[e].conf = tbl[e].conf + 2'd1;
            tbl[e].age = 2'd3;
          end else begin
            tbl[e].trip = tbl[e].iter;
            tbl[e].conf = 2'd0;
          end
          tbl[e].iter = '0;
        end
      end
      return;
    end
    for (s = 0; s < 2; s++) begin
      if (upd.cond_valid[s] && upd.meta.tage_dir[s] != upd.cond_taken[s]) break;
    end
    if (s == 2) return;
    victim = -1;
    for (e = 0; e < LoopEntries && victim < 0; e++) begin
      if (!tbl[e].valid) victim = e;
    end
    for (e = 0; e < LoopEntries && victim < 0; e++) begin
      if (tbl[e].age == 2'd0) victim = e;
    end
    if (victim >= 0) begin
      tbl[victim] = '{
          valid: 1'b1,
          tag: key,
          slot: 1'(s),
          dir: !upd.cond_taken[s],
          trip: '0,
          iter: '0,
          conf: '0,
          age: 2'd3
      };
      allocs = 1;
    end else begin
      for (e = 0; e < LoopEntries; e++) begin
        if (tbl[e].valid && tbl[e].age != 2'd0) tbl[e].age = tbl[e].age - 2'd1;
      end
      ages = 1;
    end
  endfunction

  // Run one seed and return through the error count
  task automatic run(int unsigned number, profile_t prof, longint unsigned seed);
    int unsigned reset_cycle;
    int s3_pos;
    int s4_pos;
    int pend_pos;
    int target_pos;
    block_t b;
    block_t fresh;
    ol_loop_rsp_t want_rsp;
    ol_pred_t new_pred;
    loop_entry_t before_tbl[LoopEntries];
    logic [1:0] new_dir;
    logic first_after_reset;
    logic s3_recorded;
    logic was_kept;
    logic new_rvc;
    logic new_fits;
    logic train_read;
    logic train_write;
    logic pred_read;
    logic pred_made;
    logic pred_used;
    logic want_gnt;
    logic sc_sweep;
    sram_row_t pred_row;
    int unsigned changed;
    int unsigned allocs;
    int unsigned ages;
    int unsigned invalidates;
    int unsigned off;
    blk_desc_t desc;

    rng_state = seed;
    checks = 0;
    errors = 0;
    count_retire = 0;
    count_records = 0;
    count_rewrites = 0;
    count_gained = 0;
    count_new_branch = 0;
    count_lost = 0;
    count_flush = '{default: 0};
    count_whole = 0;
    count_confident = 0;
    count_exit_pred = 0;
    count_alloc = 0;
    count_age = 0;
    count_invalidate = 0;
    count_stale = 0;
    count_clear = 0;
    count_forward = 0;
    count_train_read = 0;
    count_filtered_made = 0;
    count_filtered_skipped = 0;
    count_filtered_writes = 0;
    count_filtered_bumped = 0;
    count_filtered_yielded = 0;
    count_thr_moves = 0;
    count_sweeps = 0;
    count_full = 0;
    make_pool(prof);
    reset_cycle = Cycles / 2 + rand_below(1000);
    loop_enable = 1'b1;
    sc_enable   = 1'b1;

    // Start from reset
    idle_inputs();
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Reset in mid-traffic
      if (cycle == reset_cycle) begin
        idle_inputs();
        rst_n = 1'b0;
        model_reset();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        first_after_reset = 1'b1;
        $display("  reset at cycle %0d", cycle);
      end

      check_state();
      idle_inputs();
      for (int e = 0; e < LoopEntries; e++) before_tbl[e] = tbl[e];

      // Enables and sweeps
      if (chance_permille(prof.loop_toggle_permille)) loop_enable = !loop_enable;
      if (chance_permille(prof.sc_toggle_permille)) sc_enable = !sc_enable;
      if (sweep_left == 0 && chance_permille(prof.sweep_permille)) begin
        sweep_left = SramRows;
        sweep_mask = '0;
        sweep_ctx_only = 1'b0;
        if (chance(50)) begin
          sweep_mask.sc = 1'b1;
        end else begin
          sweep_mask.btb = 1'b1;
          sweep_ctx_only = chance(50);
        end
      end
      if (sweep_left != 0) begin
        if (sweep_left == SramRows) count_sweeps++;
        sweep.valid = 1'b1;
        sweep.mask = sweep_mask;
        sweep.ctx_only = sweep_ctx_only;
        sweep.row = sram_row_t'(SramRows - sweep_left);
        sweep_left--;
      end
      sc_sweep = sweep.valid && sweep.mask.sc;

      // Find the pipeline stages
      s3_pos   = find_stage(3);
      s4_pos   = find_stage(4);
      pend_pos = -1;
      foreach (live[i]) begin
        if (pend_pos < 0 && blocks[idx_of(live[i])].pending) pend_pos = i;
      end

      // S3 prediction of the block the lookup of last cycle described
      want_rsp = expected_rsp();
      if (s3_pos >= 0) begin
        b = blocks[idx_of(live[s3_pos])];
        b.pred = s3_prediction(b, want_rsp);
        b.rsp_iter = want_rsp.iter;
        if (b.used) count_confident++;
        if (want_rsp.hit && !tbl[look_idx].valid) count_stale++;
        if (b.used && want_rsp.dir != tbl[look_idx].dir) count_exit_pred++;
        blocks[idx_of(live[s3_pos])] = b;
        loop_s3_valid = 1'b1;
        loop_s3_id = live[s3_pos];
        loop_s3_pred = b.pred;
      end

      // Pick at most one flush, a redirect ahead of an S4 override ahead of an S3 override
      if (pend_pos >= 0 && chance(prof.resolve)) begin
        b = blocks[idx_of(live[pend_pos])];
        desc = pool_desc[b.pc_sel];
        flush = redirect_flush(
            live[pend_pos],
            b,
            desc.slot[b.pend_slot].pos,
            desc.slot[b.pend_slot].rvc,
            1'b1,
            b.actual[b.pend_slot],
            1'b0
        );
      end else if (chance(prof.trap)) begin
        target_pos = -1;
        foreach (live[i]) begin
          if (can_cut(i, pend_pos) && (target_pos < 0 || chance(40))) target_pos = i;
        end
        if (target_pos >= 0) begin
          b = blocks[idx_of(live[target_pos])];
          desc = pool_desc[b.pc_sel];
          off = rand_below(int'(b.pred.len));
          for (int s = 0; s < 2; s++) begin
            if (desc.slot[s].valid && !desc.slot[s].rvc && off == int'(desc.slot[s].pos) + 1) begin
              off = int'(desc.slot[s].pos);
            end
          end

          // Redirect at a taken branch that no slot holds, or cut before an instruction
          new_rvc  = chance(50);
          new_fits = off + int'(insn_parcels(new_rvc)) <= int'(b.pred.len);
          for (int s = 0; s < 2; s++) begin
            if (desc.slot[s].valid && int'(desc.slot[s].pos) >= off &&
                int'(desc.slot[s].pos) < off + int'(insn_parcels(
                    new_rvc
                ))) begin
              new_fits = 1'b0;
            end
          end
          if (new_fits && chance(50)) begin
            flush = redirect_flush(live[target_pos], b, parcel_t'(off), new_rvc, 1'b1, 1'b1, 1'b0);
            count_new_branch++;
          end else begin
            flush = redirect_flush(live[target_pos], b, parcel_t'(off), 1'b0, 1'b0, 1'b0, 1'b1);
          end
        end
      end
      if (!flush.valid && s4_pos >= 0 && chance(prof.s4_override)) begin
        b = blocks[idx_of(live[s4_pos])];
        new_dir = b.pred.dir ^ (chance(70) ? 2'b01 : 2'b10);
        for (int s = 0; s < 2; s++) begin
          if (!pool_desc[b.pc_sel].slot[s].valid || pool_desc[b.pc_sel].slot[s].kind != BR_COND)
          begin
            new_dir[s] = b.pred.dir[s];
          end
        end
        new_pred = predict_block(pool_start[b.pc_sel], pool_desc[b.pc_sel], new_dir, '0);
        if (new_pred.len != b.pred.len || new_pred.hist_cnt != b.pred.hist_cnt ||
            new_pred.hist_bits != b.pred.hist_bits) begin
          flush = override_flush(SRC_S4, live[s4_pos], new_pred);
          b.pred = new_pred;
          blocks[idx_of(live[s4_pos])] = b;
        end
      end
      if (!flush.valid && s3_pos >= 0 && chance(prof.s3_override)) begin
        flush = override_flush(SRC_S3, live[s3_pos], blocks[idx_of(live[s3_pos])].pred);
      end

      // Retire the oldest block once final and resolved
      if (live.size() != 0 && chance(prof.retire)) begin
        b = blocks[idx_of(live[0])];
        if (int'(b.stage) == StageFinal && !b.pending && !(flush.valid && flush.id == live[0])) begin
          retire_valid = 1'b1;
          retire_id = live[0];
          desc = pool_desc[b.pc_sel];
          commit_upd.src = UPD_COMMIT;
          commit_upd.start = pool_start[b.pc_sel];
          commit_upd.slot = desc.slot;
          for (int s = 0; s < 2; s++) begin
            commit_upd.cond_valid[s] = b.exec[s] && desc.slot[s].kind == BR_COND;
            commit_upd.cond_taken[s] = commit_upd.cond_valid[s] && b.actual[s];
          end
          commit_upd.meta.loop = '{
              hit: b.hit,
              idx: b.idx,
              slot: b.slot,
              used: b.used,
              iter: b.rsp_iter
          };
          commit_upd.meta.tage_dir = b.guess;
          commit_upd.meta.sc = b.sc;
          commit_upd_valid = (commit_upd.cond_valid != 2'b00 || chance(10)) && !chance(2);
        end
      end

      // Clear the loop predictor only while S2 to S4 are empty
      if (chance_permille(
              prof.clear_permille
          ) && s3_pos < 0 && s4_pos < 0 && find_stage(
              2
          ) < 0) begin
        loop_clear = 1'b1;
        count_clear++;
      end

      // Launch a block into S2, always in the first cycle after reset
      fresh = '0;
      if (!loop_clear && live.size() < FtqEntries && (first_after_reset || chance(
              prof.launch
          ))) begin
        fresh.pc_sel = chance(prof.endless_share) ? '0 : 6'(rand_below(pool_size));
        fresh.stage  = 3'd2;
        for (int s = 0; s < 2; s++) begin
          fresh.guess[s] = pool_has_loop[fresh.pc_sel] && pool_loop_slot[fresh.pc_sel] == 1'(s) ?
              (chance(85) ? pool_cont[fresh.pc_sel] : !pool_cont[fresh.pc_sel]) : chance(50);
        end

        // Let the long loop mispredict only its exits, so that its entry learns the right dir
        if (prof.endless_share != 0 && fresh.pc_sel == '0) begin
          fresh.guess[0] = pool_cont[0];
        end
        fresh.sc.read = chance(50);
        fresh.sc.used = 2'(rand_below(4));
        fresh.sc.sc_dir = 2'(rand_below(4));
        fresh.sc.reversed = fresh.sc.used & 2'(rand_below(4));
        loop_rd_valid = 1'b1;
        loop_rd_pc = pool_start[fresh.pc_sel];

        // Look the block up against the table at the start of the cycle
        if (loop_enable) begin
          for (int m = 0; m < 2; m++) begin
            for (int e = 0; e < LoopEntries; e++) begin
              if (!fresh.hit && tbl[e].valid && tbl[e].slot == 1'(m) && tbl[e].tag == loop_tag_of(
                      loop_rd_pc
                  )) begin
                fresh.hit  = 1'b1;
                fresh.idx  = loop_idx_t'(e);
                fresh.slot = 1'(m);
              end
            end
          end
        end
        blocks[idx_of(next_id)] = fresh;
        live.push_back(next_id);
        next_id = next_id + 1'b1;
      end
      if (live.size() == FtqEntries) count_full++;
      first_after_reset = 1'b0;

      // Corrector read and training request
      if (!sc_sweep && chance(prof.sc_read)) begin
        sc_rd_valid = 1'b1;
        sc_rd_filtered = chance(30);
        sc_rd_pc = read_pcs[rand_below(ReadPcs)];
      end
      sc_filter = chance(50);
      // Drop a granted request, so that some cycles offer no training
      if (!req_pending) begin
        sc_req.valid = 1'b0;
      end
      if (!req_pending && chance(prof.sc_train)) begin
        req_pending = 1'b1;
        sc_req.valid = 1'b1;
        sc_req.write = chance(60);
        sc_req.row = chance(50) ? sc_row_of(read_pcs[rand_below(ReadPcs)]) : sram_row_t'(rand64());
        sc_req.wdata = sc_line_t'(rand64());
      end

      // Check the combinational outputs
      #1;
      // Grant training beside a filtered read as if no read were offered
      pred_read = sc_rd_valid && sc_enable && !sc_sweep;
      pred_used = pred_read && !sc_rd_filtered;
      pred_row = sc_row_of(sc_rd_pc);
      want_gnt = sc_enable && !sc_sweep &&
          (!pred_used || (sc_req.valid && sc_req.write && sc_req.row == pred_row));
      check("sc gnt", 128'(sc_rsp.gnt), 128'(want_gnt));
      train_read  = sc_req.valid && !sc_req.write && want_gnt;
      train_write = sc_req.valid && sc_req.write && want_gnt;
      check("sc_wr_valid", 128'(sc_wr_valid), 128'(train_write));
      if (train_write) begin
        check("sc_wr_row", 128'(sc_wr_row), 128'(sc_req.row));
        check("sc_wr_data", 128'(sc_wr_data), 128'(sc_req.wdata));
      end

      // Make a filtered read only with the filter clear and no training access
      pred_made = pred_used ||
          (pred_read && sc_rd_filtered && !sc_filter && !train_read && !train_write);
      check("sc_read", 128'(sc_read), 128'((pred_made && !train_write) || train_read));
      count_filtered_made += int'(pred_read && sc_rd_filtered && pred_made);
      count_filtered_skipped += int'(pred_read && sc_rd_filtered && sc_filter);
      count_filtered_bumped += int'(pred_read && sc_rd_filtered && !sc_filter && !pred_made);
      count_filtered_writes += int'(pred_read && sc_rd_filtered && train_write);
      count_filtered_yielded += int'(pred_read && sc_rd_filtered && sc_req.valid &&
                                     !(sc_req.write && sc_req.row == pred_row));
      check("sc_write", 128'(sc_write), 128'(train_write));
      check("loop_read", 128'(loop_read), 128'(loop_rd_valid && loop_enable));

      // Corrector model, where a filtered read returns nothing
      last_pred_read = pred_used;
      last_read = pred_used || train_read;
      if (pred_used) begin
        last_row   = pred_row;
        last_known = sc_known[pred_row];
        last_data  = sc_mem[pred_row];
        if (train_write) begin
          last_known = 1'b1;
          last_data  = sc_req.wdata;
          count_forward++;
        end
      end else if (train_read) begin
        last_row   = sc_req.row;
        last_known = sc_known[sc_req.row];
        last_data  = sc_mem[sc_req.row];
        count_train_read++;
      end
      if (sc_sweep) begin
        sc_mem[sweep.row]   = '0;
        sc_known[sweep.row] = 1'b1;
      end else if (train_write) begin
        sc_mem[sc_req.row]   = sc_req.wdata;
        sc_known[sc_req.row] = 1'b1;
      end
      if (train_read || train_write) begin
        req_pending = 1'b0;
      end
      if (sc_sweep) begin
        thr = sc_thr_t'(ScThrReset);
      end else if (retire_valid && commit_upd_valid && sc_enable) begin
        for (int s = 0; s < 2; s++) begin
          if (commit_upd.cond_valid[s] && commit_upd.meta.sc.used[s] &&
              commit_upd.meta.sc.reversed[s]) begin
            count_thr_moves++;
            if (commit_upd.cond_taken[s] == commit_upd.meta.sc.sc_dir[s]) begin
              if (thr != sc_thr_t'(ScThrMin)) thr = thr - 1'b1;
            end else begin
              if (thr != '1) thr = thr + 1'b1;
            end
          end
        end
      end

      // Form the S3 record from the S3 prediction, or from an S3 override of it
      s3_recorded = 1'b0;
      if (s3_pos >= 0 && (!flush.valid || (flush.id == live[s3_pos] && !flush.whole))) begin
        b = blocks[idx_of(live[s3_pos])];
        desc = pool_desc[b.pc_sel];
        b.matched = b.hit && desc.slot[b.slot].valid && desc.slot[b.slot].kind == BR_COND;
        b.pos = desc.slot[b.slot].pos;
        b.conds_before = b.slot && desc.slot[0].valid && desc.slot[0].kind == BR_COND;
        b.count_before = model_spec(int'(b.idx));
        if (flush.valid) begin
          b = settle(b, flush.cut, flush.hist_cnt, flush.hist_bits, tbl[b.idx].dir);
        end else begin
          b = settle(b, b.pred.len, b.pred.hist_cnt, b.pred.hist_bits, tbl[b.idx].dir);
        end
        if (b.matched && b.kept) count_records++;
        blocks[idx_of(live[s3_pos])] = b;
        s3_recorded = 1'b1;
      end

      // Rewrite and remove records at a flush
      if (flush.valid) begin
        count_flush[flush.src]++;
        while (live.size() != 0 && live[live.size()-1] != flush.id) begin
          void'(live.pop_back());
        end
        if (flush.whole) begin
          void'(live.pop_back());
          count_whole++;
          next_id = flush.id;
        end else begin
          next_id = flush.id + 1'b1;
          b = blocks[idx_of(flush.id)];
          if (!s3_recorded || flush.id != loop_s3_id) begin
            if (b.matched) begin
              was_kept = b.kept;
              b = settle(b, flush.cut, flush.hist_cnt, flush.hist_bits, tbl[b.idx].dir);
              count_rewrites++;
              if (!was_kept && b.kept) count_gained++;
              if (was_kept && !b.kept) count_lost++;
            end
          end
          if (flush.src == SRC_BACKEND || flush.src == SRC_DECODE) begin
            b.pred.len = flush.cut;
            b.pred.hist_cnt = flush.hist_cnt;
            b.pred.hist_bits = flush.hist_bits;
            b.pending = 1'b0;
            if (flush.cut <= blk_len_t'(pool_desc[b.pc_sel].slot[1].pos)) b.exec[1] = 1'b0;
            if (flush.cut <= blk_len_t'(pool_desc[b.pc_sel].slot[0].pos)) b.exec[0] = 1'b0;
          end
          blocks[idx_of(flush.id)] = b;
        end
      end

      // Retire and train from the table at the start of the cycle
      if (retire_valid) begin
        b = blocks[idx_of(live[0])];
        if (pool_has_loop[b.pc_sel] && b.exec[pool_loop_slot[b.pc_sel]]) begin
          pool_count[b.pc_sel] =
              loop_next(int'(b.pc_sel), pool_count[b.pc_sel], b.actual[pool_loop_slot[b.pc_sel]]);

          // Switch the long loop between a short trip, which makes its entry confident, and a
          // trip past the largest count, which invalidates the confident entry
          if (prof.endless_share != 0 && b.pc_sel == '0 && pool_count[0] == 0) begin
            pool_exits++;
            if (pool_trip[0] == LongTrip || pool_exits == ShortExits) begin
              pool_trip[0] = pool_trip[0] == LongTrip ? ShortTrip : LongTrip;
              pool_exits   = 0;
            end
          end
        end
        void'(live.pop_front());
        count_retire++;
        if (commit_upd_valid && loop_enable && !loop_clear) begin
          train_table(commit_upd, allocs, ages, invalidates);
          count_alloc += allocs;
          count_age += ages;
          count_invalidate += invalidates;
        end
      end

      // Keep the lookup that S3 sees next cycle
      look_valid = loop_rd_valid && loop_enable;
      look_hit   = fresh.hit && look_valid;
      look_idx   = fresh.idx;
      look_slot  = fresh.slot;

      // Clear every entry and record
      if (loop_clear) begin
        for (int e = 0; e < LoopEntries; e++) tbl[e] = '0;
        foreach (live[i]) blocks[idx_of(live[i])].matched = 1'b0;
      end

      // Count the changed entries
      changed = 0;
      for (int e = 0; e < LoopEntries; e++) begin
        if (tbl[e] != before_tbl[e]) changed++;
      end
      check("loop_write_count", 128'(loop_write_count), 128'(changed));

      // Advance the pipeline, settling the outcomes of blocks that become final
      foreach (live[i]) begin
        b = blocks[idx_of(live[i])];
        if (int'(b.stage) == 4) begin
          b = finalize(b, i);
        end
        if (int'(b.stage) < StageFinal) b.stage = b.stage + 1'b1;
        blocks[idx_of(live[i])] = b;
      end

      @(negedge clk);
    end

    $display("run %0d (%s, seed %0h): %0d cycles, %0d checks, %0d errors", number, prof.name, seed,
             Cycles, checks, errors);
    $display("  %0d retires, %0d kept records, %0d rewrites, %0d full-queue cycles", count_retire,
             count_records, count_rewrites, count_full);
    $display("  records: %0d kept by a later flush, %0d dropped by one", count_gained, count_lost);
    $display("  flushes: %0d back end, %0d decode, %0d S4, %0d S3, %0d whole, %0d at a new branch",
             count_flush[SRC_BACKEND], count_flush[SRC_DECODE], count_flush[SRC_S4],
             count_flush[SRC_S3], count_whole, count_new_branch);
    $display("  loop: %0d confident uses, %0d exit predictions, %0d allocations, %0d age passes",
             count_confident, count_exit_pred, count_alloc, count_age);
    $display("  loop: %0d invalidations, %0d S3 reads of an entry invalidated since S2, %0d clears",
             count_invalidate, count_stale, count_clear);
    $display(
        "  corrector: %0d forwarded reads, %0d training reads, %0d threshold moves, %0d sweeps",
        count_forward, count_train_read, count_thr_moves, count_sweeps);
    $display("  corrector: filtered reads %0d made, %0d skipped, %0d skipped for training",
             count_filtered_made, count_filtered_skipped, count_filtered_bumped);
    $display("  corrector: %0d same-row writes and %0d other grants beside a filtered read",
             count_filtered_writes, count_filtered_yielded);
    check("filtered corrector reads made", 128'(count_filtered_made != 0), 128'(1));
    check("filtered corrector reads skipped", 128'(count_filtered_skipped != 0), 128'(1));
    check("same-row writes beside a filtered read", 128'(count_filtered_writes != 0), 128'(1));
    check("filtered reads skipped for training", 128'(count_filtered_bumped != 0), 128'(1));
    check("other grants beside a filtered read", 128'(count_filtered_yielded != 0), 128'(1));
  endtask

  // Cold loop branch allocated with the wrong dir
  // The branch is always taken and TAGE predicts it not taken, so every miss allocates an entry
  // whose dir is not taken. Its next outcome is an exit with no iteration and must drop it.
  task automatic run_cold_loop();
    pc_t start;
    blk_desc_t desc;
    ol_pred_t pred;
    ol_loop_rsp_t rsp;
    ftq_id_t id;

    checks = 0;
    errors = 0;
    loop_enable = 1'b1;
    sc_enable = 1'b1;
    start = pc_t'(64'h40_1234);
    desc = '0;
    desc.len = blk_len_t'(BlockParcels);
    desc.slot[0] = '{valid: 1'b1, pos: 4'd4, kind: BR_COND, rvc: 1'b1, target: start};
    pred = predict_block(start, desc, 2'b00, '0);

    // Start from reset
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    id = '0;

    for (int outcome = 0; outcome < 8; outcome++) begin
      // Look the block up in S2
      idle_inputs();
      loop_rd_valid = 1'b1;
      loop_rd_pc = start;
      @(negedge clk);

      // Record it at S3 with the not-taken TAGE direction
      idle_inputs();
      loop_s3_valid = 1'b1;
      loop_s3_id = id;
      loop_s3_pred = pred;
      #1;
      rsp = loop_rsp;
      check("cold loop hit", 128'(rsp.hit), 128'(outcome % 2));
      check("cold loop confident", 128'(rsp.confident), 128'(0));
      @(negedge clk);

      // Retire it taken
      idle_inputs();
      retire_valid = 1'b1;
      retire_id = id;
      commit_upd_valid = 1'b1;
      commit_upd.src = UPD_COMMIT;
      commit_upd.start = start;
      commit_upd.slot = desc.slot;
      commit_upd.cond_valid = 2'b01;
      commit_upd.cond_taken = 2'b01;
      commit_upd.meta.loop = '{
          hit: rsp.hit,
          idx: rsp.idx,
          slot: rsp.slot,
          used: 1'b0,
          iter: rsp.iter
      };
      @(negedge clk);

      // Expect a new entry after a miss and no entry after a hit
      idle_inputs();
      check("cold loop entry valid", 128'(u_sc_loop.u_loop.table_q[0].valid),
            128'(outcome % 2 == 0));
      check("cold loop entry dir", 128'(u_sc_loop.u_loop.table_q[0].dir), 128'(0));
      for (int e = 0; e < LoopEntries; e++) begin
        check($sformatf("cold loop entry %0d conf", e), 128'(u_sc_loop.u_loop.table_q[e].conf),
              128'(0));
      end
      for (int e = 1; e < LoopEntries; e++) begin
        check($sformatf("cold loop entry %0d valid", e), 128'(u_sc_loop.u_loop.table_q[e].valid),
              128'(0));
      end
      id = id + 1'b1;
    end

    $display("cold loop branch: %0d outcomes, %0d checks, %0d errors", 8, checks, errors);
  endtask

  // Fixed seeds, one per profile, then the directed cases
  initial begin
    int unsigned passed;
    int unsigned failed;
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    idle_inputs();
    sc_req = '0;
    @(negedge clk);
    run_cold_loop();
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
    end
    for (int p = 0; p < Profiles; p++) begin
      run(p, profiles[p], 64'h9E3779B97F4A7C15 * (longint'(p) + 64'd1));
      if (errors == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "loop predictor and corrector test failed");
    end
    $finish;
  end

endmodule
