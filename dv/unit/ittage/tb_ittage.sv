// Indirect tables testbench

module tb_ittage;
  import ol_pkg::*;

  localparam int unsigned Cycles = 6000;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned PoolSize = 8;
  localparam int unsigned Tables = IttageTables;
  localparam int unsigned Rows = SramRows;
  localparam int unsigned UpperLsb = IttTargetBits + 1;
  localparam int unsigned Contexts = 4;

  // Random profiles, in percent per cycle or per request
  typedef struct {
    string name;
    int unsigned read;
    int unsigned filtered;
    int unsigned train;
    int unsigned write;
    int unsigned same_row;
    int unsigned flush;
    int unsigned ctx_sweep;
    int unsigned other_sweep;
    int unsigned turn_off;
    int unsigned reset;
  } profile_t;

  localparam int unsigned Profiles = 5;
  profile_t profiles[Profiles];

  initial begin
    profiles[0] = '{"mixed", 60, 10, 60, 50, 30, 0, 0, 1, 0, 0};
    profiles[1] = '{"same-row writes", 80, 0, 80, 80, 70, 0, 0, 0, 0, 0};
    profiles[2] = '{"sweeps", 50, 10, 70, 50, 30, 2, 2, 2, 0, 0};
    profiles[3] = '{"filtered reads", 80, 70, 70, 50, 40, 1, 1, 0, 0, 0};
    profiles[4] = '{"resets and enables", 60, 20, 60, 50, 30, 1, 1, 1, 3, 2};
  end

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Design ports
  logic enable;
  logic filter;
  ol_sweep_t sweep;
  logic rd_valid;
  logic rd_filtered;
  pc_t rd_pc;
  ol_ckpt_t rd_ckpt;
  ctx_id_t rd_ctx;
  ol_itt_rsp_t rsp;
  ol_itt_upd_req_t [Tables-1:0] upd_req;
  ol_itt_upd_rsp_t [Tables-1:0] upd_rsp;
  logic [Tables-1:0] wr_valid;
  itt_row_t [Tables-1:0] wr_row;
  itt_entry_t [Tables-1:0] wr_data;
  logic [1:0] read_count;
  logic [1:0] write_count;

  ol_ittage dut (
      .clk_i        (clk),
      .clk_en_i     (1'b1),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .filter_i     (filter),
      .sweep_i      (sweep),
      .rd_valid_i   (rd_valid),
      .rd_filtered_i(rd_filtered),
      .rd_pc_i      (rd_pc),
      .rd_ckpt_i    (rd_ckpt),
      .rd_ctx_i     (rd_ctx),
      .rsp_o        (rsp),
      .upd_req_i    (upd_req),
      .upd_rsp_o    (upd_rsp),
      .wr_valid_o   (wr_valid),
      .wr_row_o     (wr_row),
      .wr_data_o    (wr_data),
      .read_count_o (read_count),
      .write_count_o(write_count)
  );

  // Model of the tables
  itt_entry_t table_q[Tables][Rows];

  // Results expected in the next cycle
  logic [Tables-1:0] expect_valid;
  itt_row_t [Tables-1:0] expect_row;
  itt_entry_t [Tables-1:0] expect_data;
  ol_itt_rsp_t expect_rsp;

  // Blocks that reads and training writes share, so that tags hit
  pc_t pool_pc[PoolSize];
  ol_ckpt_t pool_ckpt[PoolSize];

  // Counters
  int unsigned checks;
  int unsigned errors;
  int unsigned count_reads;
  int unsigned count_hits;
  int unsigned count_train_reads;
  int unsigned count_writes;
  int unsigned count_merged;
  int unsigned count_refused;
  int unsigned count_filtered_made;
  int unsigned count_flushes;
  int unsigned count_ctx_sweeps;
  int unsigned count_ctx_cleared;
  int unsigned count_kept_fields;
  int unsigned count_resets;

  // Random numbers
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic logic chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic ol_ckpt_t random_ckpt();
    logic [$bits(ol_ckpt_t)-1:0] bits;
    for (int i = 0; i < $bits(ol_ckpt_t); i += 64) begin
      bits = $bits(ol_ckpt_t)'({bits, 64'(rand64())});
    end
    return ol_ckpt_t'(bits);
  endfunction

  // Report a mismatch
  task automatic check(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= MaxReports) begin
        $display("  mismatch at %0t: %s got %0h expected %0h", $time, what, got, want);
      end
    end
  endtask

  // Drive every input idle
  task automatic idle_inputs();
    enable = 1'b1;
    filter = 1'b1;
    sweep = '0;
    rd_valid = 1'b0;
    rd_filtered = 1'b0;
    rd_pc = '0;
    rd_ckpt = '0;
    rd_ctx = '0;
    upd_req = '0;
  endtask

  // Pick a random entry, with the tag of a pool block in most cases
  function automatic itt_entry_t random_entry(int unsigned j);
    itt_entry_t  entry;
    int unsigned pick;
    pick = rand_below(PoolSize);
    entry.valid = chance(85);
    entry.tag = chance(70) ? itt_tag_of(pool_pc[pick], pool_ckpt[pick], j) : itt_tag_t'(rand64());
    entry.ctx = ctx_id_t'(rand_below(Contexts));
    entry.target = IttTargetBits'(rand64());
    entry.conf = 2'(rand64());
    entry.u = chance(50);
    return entry;
  endfunction

  // Check the results of the reads of the last cycle
  task automatic check_registered();
    for (int unsigned j = 0; j < Tables; j++) begin
      check($sformatf("table %0d rdata_valid", j), 128'(upd_rsp[j].rdata_valid),
            128'(expect_valid[j]));
      if (expect_valid[j]) begin
        check($sformatf("table %0d rdata_row", j), 128'(upd_rsp[j].rdata_row), 128'(expect_row[j]));
        check($sformatf("table %0d rdata", j), 128'(upd_rsp[j].rdata), 128'(expect_data[j]));
      end
    end
    check("rsp.meta.read", 128'(rsp.meta.read), 128'(expect_rsp.meta.read));
    check("rsp.hit", 128'(rsp.hit), 128'(expect_rsp.hit));
    if (expect_rsp.meta.read) begin
      check("rsp.meta", 128'(rsp.meta), 128'(expect_rsp.meta));
    end
    if (expect_rsp.hit) begin
      check("rsp.target", 128'(rsp.target), 128'(expect_rsp.target));
    end
  endtask

  // Check the ports in one cycle with driven inputs, then apply the cycle to the model
  task automatic apply_cycle();
    logic sweep_on;
    logic pred_read;
    logic pred_used;
    logic pred_open;
    itt_row_t rd_row[Tables];
    itt_tag_t rd_tag[Tables];
    logic gnt[Tables];
    logic train_read[Tables];
    logic train_write[Tables];
    int unsigned reads;
    int unsigned writes;
    ol_itt_rsp_t next_rsp;

    #1;
    sweep_on = sweep.valid && sweep.mask.ittage;
    pred_read = rd_valid && enable && !sweep_on;
    pred_used = pred_read && !rd_filtered;
    pred_open = pred_read && rd_filtered && !filter;
    reads = 0;
    writes = 0;
    next_rsp = '0;
    if (pred_used) begin
      next_rsp.meta.read = 1'b1;
    end

    for (int unsigned j = 0; j < Tables; j++) begin
      rd_row[j] = itt_row_of(rd_pc, rd_ckpt, j);
      rd_tag[j] = itt_tag_of(rd_pc, rd_ckpt, j);

      // Grant a free macro, or a write to the row prediction reads
      gnt[j] = enable && !sweep_on &&
          (!pred_used || (upd_req[j].write && upd_req[j].row == rd_row[j]));
      train_read[j] = upd_req[j].valid && !upd_req[j].write && gnt[j];
      train_write[j] = upd_req[j].valid && upd_req[j].write && gnt[j];
      check($sformatf("table %0d gnt", j), 128'(upd_rsp[j].gnt), 128'(gnt[j]));
      check($sformatf("table %0d wr_valid", j), 128'(wr_valid[j]), 128'(train_write[j]));
      if (train_write[j]) begin
        check($sformatf("table %0d wr_row", j), 128'(wr_row[j]), 128'(upd_req[j].row));
        check($sformatf("table %0d wr_data", j), 128'(wr_data[j]), 128'(upd_req[j].wdata));
      end
      count_refused += int'(upd_req[j].valid && !gnt[j]);
      count_train_reads += int'(train_read[j]);
      count_writes += int'(train_write[j]);
      count_merged += int'(train_write[j] && pred_used);

      // Count the macro accesses, a filtered read only where training leaves the macro free
      reads += int'(train_read[j]);
      if (pred_used || (pred_open && !train_read[j] && !train_write[j])) begin
        reads++;
      end
      count_filtered_made += int'(pred_open && !train_read[j] && !train_write[j]);
      writes += int'(train_write[j]);

      // Return the read row, with a write of the same cycle already applied
      expect_valid[j] = pred_used || train_read[j];
      if (train_read[j]) begin
        expect_row[j]  = upd_req[j].row;
        expect_data[j] = table_q[j][upd_req[j].row];
      end else if (pred_used) begin
        expect_row[j]  = rd_row[j];
        expect_data[j] = train_write[j] ? upd_req[j].wdata : table_q[j][rd_row[j]];
      end

      // Form the S3 result, the longest hitting table giving the target
      if (pred_used) begin
        next_rsp.meta.row[j] = rd_row[j];
        next_rsp.meta.tag[j] = rd_tag[j];
        next_rsp.meta.hit[j] = expect_data[j].valid && expect_data[j].tag == rd_tag[j] &&
            expect_data[j].ctx == rd_ctx;
        next_rsp.meta.u[j] = expect_data[j].valid && expect_data[j].u;
        if (next_rsp.meta.hit[j]) begin
          next_rsp.hit = 1'b1;
          next_rsp.target = {rd_pc[VaddrBits-1:UpperLsb], expect_data[j].target};
        end
      end
    end
    check("read_count", 128'(read_count), 128'(reads));
    check("write_count", 128'(write_count), 128'(writes));
    count_reads += int'(pred_used);
    count_hits += int'(next_rsp.hit);

    // Apply writes and sweeps to the model
    for (int unsigned j = 0; j < Tables; j++) begin
      if (train_write[j]) begin
        table_q[j][upd_req[j].row] = upd_req[j].wdata;
      end
      if (sweep_on && !sweep.ctx_only) begin
        table_q[j][sweep.row] = '0;
      end
      if (sweep_on && sweep.ctx_only && sweep.phase && table_q[j][sweep.row].valid &&
          table_q[j][sweep.row].ctx == sweep.ctx) begin
        table_q[j][sweep.row].valid = 1'b0;
        count_ctx_cleared++;
      end
    end

    @(negedge clk);
    expect_rsp = next_rsp;
    check_registered();
  endtask

  // Drive one cycle of traffic
  task automatic traffic_cycle(profile_t prof, logic other_sweep);
    int unsigned pick;
    idle_inputs();
    enable = !chance(prof.turn_off);
    filter = chance(50);

    // Any sweep holds prediction, and only an indirect-table sweep refuses training
    if (other_sweep) begin
      sweep.valid = 1'b1;
      sweep.mask = '0;
      sweep.mask.btb = 1'b1;
      sweep.row = sram_row_t'(rand64());
    end else if (chance(prof.read)) begin
      pick = rand_below(PoolSize);
      rd_valid = 1'b1;
      rd_filtered = chance(prof.filtered);
      rd_pc = chance(80) ? pool_pc[pick] : pc_t'(rand64());
      rd_ckpt = pool_ckpt[pick];
      rd_ctx = ctx_id_t'(rand_below(Contexts));
    end

    // Request each training port, often at the row of the prediction read
    for (int unsigned j = 0; j < Tables; j++) begin
      if (chance(prof.train)) begin
        pick = rand_below(PoolSize);
        upd_req[j].valid = 1'b1;
        upd_req[j].write = chance(prof.write);
        if (rd_valid && chance(prof.same_row)) begin
          upd_req[j].row = itt_row_of(rd_pc, rd_ckpt, j);
        end else begin
          upd_req[j].row = itt_row_of(pool_pc[pick], pool_ckpt[pick], j);
        end
        upd_req[j].wdata = random_entry(j);
      end
    end
    apply_cycle();
  endtask

  // Clear every row, as the reset sweep and a FLUSH command do, with training offered meanwhile
  task automatic full_sweep(profile_t prof);
    for (int unsigned r = 0; r < Rows; r++) begin
      idle_inputs();
      sweep.valid = 1'b1;
      sweep.mask.ittage = 1'b1;
      sweep.row = sram_row_t'(r);
      for (int unsigned j = 0; j < Tables; j++) begin
        upd_req[j].valid = chance(prof.train);
        upd_req[j].write = chance(prof.write);
        upd_req[j].row   = itt_row_t'(rand64());
        upd_req[j].wdata = random_entry(j);
      end
      apply_cycle();
    end
  endtask

  // Read and write back every row, clearing the valid bit of the entries of one context ID
  task automatic ctx_sweep(ctx_id_t ctx);
    for (int unsigned r = 0; r < Rows; r++) begin
      for (int phase = 0; phase < 2; phase++) begin
        idle_inputs();
        sweep.valid = 1'b1;
        sweep.mask.btb = 1'b1;
        sweep.mask.ittage = 1'b1;
        sweep.ctx_only = 1'b1;
        sweep.phase = 1'(phase);
        sweep.ctx = ctx;
        sweep.row = sram_row_t'(r);
        apply_cycle();
      end
    end
    count_ctx_sweeps++;
  endtask

  // Read every row of every table through the training ports and compare it with the model
  task automatic read_back();
    for (int unsigned r = 0; r < Rows; r++) begin
      idle_inputs();
      for (int unsigned j = 0; j < Tables; j++) begin
        upd_req[j].valid = 1'b1;
        upd_req[j].row   = itt_row_t'(r);
      end
      apply_cycle();
      for (int unsigned j = 0; j < Tables; j++) begin
        if (!expect_data[j].valid && expect_data[j] != '0) begin
          count_kept_fields++;
        end
      end
    end
  endtask

  // Fill every row with random entries, some of them invalid with other fields set
  task automatic fill_tables();
    for (int unsigned r = 0; r < Rows; r++) begin
      idle_inputs();
      for (int unsigned j = 0; j < Tables; j++) begin
        upd_req[j].valid = 1'b1;
        upd_req[j].write = 1'b1;
        upd_req[j].row   = itt_row_t'(r);
        upd_req[j].wdata = random_entry(j);
      end
      apply_cycle();
    end
  endtask

  // Reset for a few cycles, then run the reset sweep
  task automatic reset_cycle(profile_t prof, int unsigned length);
    rst_n = 1'b0;
    idle_inputs();
    for (int unsigned i = 0; i < length; i++) begin
      #1;
      for (int unsigned j = 0; j < Tables; j++) begin
        check($sformatf("table %0d rdata_valid in reset", j), 128'(upd_rsp[j].rdata_valid),
              128'(0));
        check($sformatf("table %0d wr_valid in reset", j), 128'(wr_valid[j]), 128'(0));
      end
      check("rsp.meta.read in reset", 128'(rsp.meta.read), 128'(0));
      @(negedge clk);
    end
    rst_n = 1'b1;
    expect_valid = '0;
    expect_rsp = '0;
    count_resets++;
    full_sweep(prof);
  endtask

  // Run one seed
  task automatic run(int unsigned number, profile_t prof, longint unsigned seed);
    int unsigned cycle;
    rng_state = seed;
    errors = 0;
    checks = 0;
    count_reads = 0;
    count_hits = 0;
    count_train_reads = 0;
    count_writes = 0;
    count_merged = 0;
    count_refused = 0;
    count_filtered_made = 0;
    count_flushes = 0;
    count_ctx_sweeps = 0;
    count_ctx_cleared = 0;
    count_kept_fields = 0;
    count_resets = 0;
    for (int p = 0; p < int'(PoolSize); p++) begin
      pool_pc[p]   = pc_t'(rand64());
      pool_ckpt[p] = random_ckpt();
    end
    $display("run %0d (%s, seed %0h): starting", number, prof.name, seed);

    // Start from reset and the reset sweep, then fill every row
    @(negedge clk);
    reset_cycle(prof, 2 + rand_below(3));
    fill_tables();

    // Run traffic with flushes, context sweeps and resets among it
    cycle = 0;
    while (cycle < Cycles) begin
      if (chance(prof.reset) && chance(5)) begin
        reset_cycle(prof, 1 + rand_below(3));
        fill_tables();
        cycle += 2 * Rows;
      end else if (chance(prof.flush) && chance(5)) begin
        full_sweep(prof);
        count_flushes++;
        cycle += Rows;
      end else if (chance(prof.ctx_sweep) && chance(5)) begin
        ctx_sweep(ctx_id_t'(rand_below(Contexts)));
        cycle += 2 * Rows;
      end else begin
        traffic_cycle(prof, chance(prof.other_sweep));
        cycle++;
      end
    end

    // Sweep one context and then flush, reading every row back after each
    ctx_sweep(ctx_id_t'(rand_below(Contexts)));
    read_back();
    full_sweep(prof);
    count_flushes++;
    read_back();

    $display("run %0d (%s): %0d checks, %0d errors", number, prof.name, checks, errors);
    $display("  %0d prediction reads, %0d with a hit, %0d filtered reads made", count_reads,
             count_hits, count_filtered_made);
    $display("  %0d training reads, %0d writes, %0d merged with a prediction read, %0d refused",
             count_train_reads, count_writes, count_merged, count_refused);
    $display("  %0d flushes, %0d context sweeps clearing %0d entries, %0d resets", count_flushes,
             count_ctx_sweeps, count_ctx_cleared, count_resets);
    $display("  %0d invalid entries read back with other fields kept", count_kept_fields);

    // Require the cases the run is for
    check("prediction reads with a hit", 128'(count_hits != 0), 128'(1));
    check("writes merged with a prediction read", 128'(count_merged != 0), 128'(1));
    check("entries cleared by a context sweep", 128'(count_ctx_cleared != 0), 128'(1));
    check("invalid entries with other fields kept", 128'(count_kept_fields != 0), 128'(1));
  endtask

  // Fixed seeds, two per profile
  initial begin
    int unsigned passed;
    int unsigned failed;
    int unsigned number;
    passed = 0;
    failed = 0;
    number = 0;
    rst_n  = 1'b0;
    idle_inputs();
    expect_valid = '0;
    expect_rsp   = '0;
    for (int p = 0; p < Profiles; p++) begin
      for (int s = 0; s < 2; s++) begin
        run(number, profiles[p], 64'hD1B54A32D192ED03 * (longint'(number) + 64'd1));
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
      $fatal(1, "indirect tables test failed");
    end
    $finish;
  end

endmodule
