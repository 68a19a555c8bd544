// Direction predictor testbench

module tb_tage;
  import ol_pkg::*;

  localparam int unsigned Cycles = 12000;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned PoolSize = 12;
  localparam int unsigned SweepRows = SramRows;
  localparam int unsigned TageRows = OL_CFG.tage_rows;

  // Random profiles, in percent per cycle or per request
  typedef struct {
    string name;
    int unsigned read;
    int unsigned bim_train;
    int unsigned tage_train;
    int unsigned write;
    int unsigned same_row;
    int unsigned same_half;
    int unsigned pool_row;
    int unsigned turn_off;
    int unsigned sweep;
    int unsigned other_sweep;
    int unsigned reset;
    int unsigned filtered;
  } profile_t;

  localparam int unsigned Profiles = 6;
  profile_t profiles[Profiles];

  initial begin
    profiles[0] = '{"mixed", 70, 40, 40, 50, 20, 20, 60, 1, 0, 1, 0, 20};
    profiles[1] = '{"bypass", 90, 80, 80, 80, 60, 20, 60, 0, 0, 0, 0, 20};
    profiles[2] = '{"training reads", 50, 90, 90, 20, 20, 30, 70, 0, 0, 1, 0, 20};
    profiles[3] = '{"sweeps and enables", 70, 50, 50, 50, 20, 20, 60, 4, 1, 2, 0, 20};
    profiles[4] = '{"resets", 70, 50, 50, 50, 25, 20, 60, 1, 1, 1, 1, 20};
    profiles[5] = '{"filtered reads", 90, 70, 70, 60, 40, 30, 60, 0, 0, 1, 0, 70};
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
  ol_dir_rsp_t rsp;
  ol_bim_upd_req_t bim_req;
  ol_bim_upd_rsp_t bim_rsp;
  ol_tage_upd_req_t [TageTables-1:0] tage_req;
  ol_tage_upd_rsp_t [TageTables-1:0] tage_rsp;
  logic wr_valid;
  sram_row_t wr_row;
  logic [BimRowBits-1:0] wr_pred;
  logic [BimHystRowBits-1:0] wr_hyst;
  logic [TageTables-1:0] tage_wr_valid;
  logic [TageTables-1:0] tage_wr_aging;
  tage_row_t [TageTables-1:0] tage_wr_row;
  tage_line_t [TageTables-1:0] tage_wr_data;
  logic [2:0] read_count;
  logic [1:0] write_count;
  logic [3:0] tage_read_count;
  logic [2:0] tage_write_count;

  ol_tage dut (
      .clk_i             (clk),
      .clk_en_i          (1'b1),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .filter_i          (filter),
      .sweep_i           (sweep),
      .rd_valid_i        (rd_valid),
      .rd_filtered_i     (rd_filtered),
      .rd_pc_i           (rd_pc),
      .rd_ckpt_i         (rd_ckpt),
      .rsp_o             (rsp),
      .upd_req_i         (bim_req),
      .upd_rsp_o         (bim_rsp),
      .tage_upd_req_i    (tage_req),
      .tage_upd_rsp_o    (tage_rsp),
      .wr_valid_o        (wr_valid),
      .wr_row_o          (wr_row),
      .wr_pred_o         (wr_pred),
      .wr_hyst_o         (wr_hyst),
      .tage_wr_valid_o   (tage_wr_valid),
      .tage_wr_aging_o   (tage_wr_aging),
      .tage_wr_row_o     (tage_wr_row),
      .tage_wr_data_o    (tage_wr_data),
      .read_count_o      (read_count),
      .write_count_o     (write_count),
      .tage_read_count_o (tage_read_count),
      .tage_write_count_o(tage_write_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Table model

  logic [BimRowBits-1:0] bim_pred_mem[SramRows];
  logic [BimHystRowBits-1:0] bim_hyst_mem[SramRows];
  tage_line_t tage_mem[TageTables][TageRows];

  // Expected registered outputs of the next cycle
  ol_dir_rsp_t expect_rsp;
  logic expect_bim_valid;
  sram_row_t expect_bim_row;
  logic [BimRowBits-1:0] expect_bim_pred;
  logic [BimHystRowBits-1:0] expect_bim_hyst;
  logic [TageTables-1:0] expect_tage_valid;
  tage_row_t expect_tage_row[TageTables];
  tage_line_t expect_tage_line[TageTables];
  logic expect_known;

  // Blocks that reads and training writes share, so that tags hit
  pc_t pool_pc[PoolSize];
  ol_ckpt_t pool_ckpt[PoolSize];

  // Counters
  int unsigned checks;
  int unsigned errors;
  int unsigned count_reads;
  int unsigned count_bim_bypass;
  int unsigned count_tage_bypass;
  int unsigned count_bim_train_reads;
  int unsigned count_tage_train_reads;
  int unsigned count_both_halves;
  int unsigned count_refused;
  int unsigned count_hits;
  int unsigned count_use_alt;
  int unsigned count_alt_table;
  int unsigned count_sweeps;
  int unsigned count_other_sweeps;
  int unsigned count_resets;
  int unsigned count_filtered_made;
  int unsigned count_filtered_skipped;
  int unsigned count_filtered_writes;
  int unsigned count_filtered_yielded;
  int unsigned count_filtered_bumped;
  int unsigned count_provider[TageTables+1];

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

  // Pick of one slot, written from the tagged-table rules
  function automatic tage_pick_t model_pick(ol_tage_meta_t meta, int unsigned s, logic bim_pred,
                                            logic bim_hyst);
    tage_pick_t pick;
    int provider;
    int alt;
    logic [TageCtrBits-1:0] ctr;
    pick = '0;
    provider = -1;
    alt = -1;
    for (int t = TageTables - 1; t >= 0; t--) begin
      if (meta.hit[s][t]) begin
        if (provider < 0) begin
          provider = t;
        end else if (alt < 0) begin
          alt = t;
        end
      end
    end
    pick.provider = tage_prov_t'(provider + 1);
    pick.alt = tage_prov_t'(alt + 1);
    pick.alt_dir = alt < 0 ? bim_pred : meta.ctr[s][alt][TageCtrBits-1];
    if (provider < 0) begin
      pick.prov_dir = bim_pred;
      pick.dir = bim_pred;
      pick.low_conf = bim_pred != bim_hyst;
    end else begin
      ctr = meta.ctr[s][provider];
      pick.prov_dir = ctr[TageCtrBits-1];
      pick.use_alt = (ctr == 3 || ctr == 4) && meta.u[s][provider] == 0;
      pick.dir = pick.use_alt ? pick.alt_dir : pick.prov_dir;
      pick.low_conf = ctr >= 2 && ctr <= 5;
    end
    return pick;
  endfunction

  // S2 result of a read after the writes of its cycle
  function automatic ol_dir_rsp_t model_read(pc_t pc, ol_ckpt_t ckpt);
    ol_dir_rsp_t result;
    logic [BimIdxBits-1:0] index;
    tage_row_t row;
    tage_tag_t tag;
    tage_line_t line;
    result = '0;
    for (int s = 0; s < 2; s++) begin
      index = {bim_block_of(pc), 1'(s)};
      result.bim_pred[s] = bim_pred_mem[index[BimIdxBits-1:5]][index[4:0]];
      result.bim_hyst[s] = bim_hyst_mem[index[BimIdxBits-1:5]][index[4:2]];
    end
    for (int t = 0; t < TageTables; t++) begin
      row = tage_row_of(pc, ckpt, t);
      tag = tage_tag_of(pc, ckpt, t);
      line = tage_mem[t][row];
      result.meta.row[t] = row;
      result.meta.tag[t] = tag;
      for (int s = 0; s < 2; s++) begin
        result.meta.hit[s][t] = line[s].tag == tag;
        result.meta.ctr[s][t] = line[s].ctr;
        result.meta.u[s][t]   = line[s].u;
      end
    end
    for (int s = 0; s < 2; s++) begin
      result.pick[s] = model_pick(result.meta, s, result.bim_pred[s], result.bim_hyst[s]);
      result.dir[s]  = result.pick[s].dir;
    end
    return result;
  endfunction

  // Drive nothing
  task automatic idle_inputs();
    enable = 1'b1;
    filter = 1'b0;
    sweep = '0;
    rd_valid = 1'b0;
    rd_filtered = 1'b0;
    rd_pc = '0;
    rd_ckpt = '0;
    bim_req = '0;
    tage_req = '0;
  endtask

  // Training request of the bimodal port
  function automatic ol_bim_upd_req_t random_bim_req(profile_t prof, logic reading,
                                                     sram_row_t rd_row);
    ol_bim_upd_req_t req;
    req = '0;
    req.valid = chance(prof.bim_train);
    req.write = chance(prof.write);
    req.row = sram_row_t'(rand64());
    if (reading && chance(prof.same_row)) begin
      req.row = rd_row;
    end
    req.pred = BimRowBits'(rand64());
    req.hyst = BimHystRowBits'(rand64());
    return req;
  endfunction

  // Training request of one tagged table, often at a pool block's row and tag
  function automatic ol_tage_upd_req_t random_tage_req(profile_t prof, int unsigned t,
                                                       logic reading, tage_row_t rd_row);
    ol_tage_upd_req_t req;
    int unsigned pick;
    pick = rand_below(PoolSize);
    req = '0;
    req.valid = chance(prof.tage_train);
    req.write = chance(prof.write);
    req.aging = chance(20);
    req.row = tage_row_t'(rand64());
    if (chance(prof.pool_row)) begin
      req.row = tage_row_of(pool_pc[pick], pool_ckpt[pick], t);
    end
    if (reading && chance(prof.same_row)) begin
      req.row = rd_row;
    end else if (reading && chance(prof.same_half)) begin
      req.row = {rd_row[TageIdxBits-1], SramRowBits'(rand64())};
    end
    for (int s = 0; s < 2; s++) begin
      req.wdata[s].tag = chance(70) ? tage_tag_of(pool_pc[pick], pool_ckpt[pick], t) :
          tage_tag_t'(rand64());
      req.wdata[s].ctr = TageCtrBits'(rand64());
      req.wdata[s].u = TageUsefulBits'(rand64());
    end
    return req;
  endfunction

  // Compare the registered outputs with the model
  task automatic check_registered();
    check("rsp", 128'(rsp.dir), 128'(expect_rsp.dir));
    check("rsp bim_pred", 128'(rsp.bim_pred), 128'(expect_rsp.bim_pred));
    check("rsp bim_hyst", 128'(rsp.bim_hyst), 128'(expect_rsp.bim_hyst));
    check("rsp pick 0", 128'(rsp.pick[0]), 128'(expect_rsp.pick[0]));
    check("rsp pick 1", 128'(rsp.pick[1]), 128'(expect_rsp.pick[1]));
    check("rsp meta row", 128'(rsp.meta.row), 128'(expect_rsp.meta.row));
    check("rsp meta tag", 128'(rsp.meta.tag), 128'(expect_rsp.meta.tag));
    check("rsp meta hit", 128'(rsp.meta.hit), 128'(expect_rsp.meta.hit));
    check("rsp meta ctr", 128'(rsp.meta.ctr), 128'(expect_rsp.meta.ctr));
    check("rsp meta u", 128'(rsp.meta.u), 128'(expect_rsp.meta.u));
    for (int s = 0; s < 2; s++) begin
      check($sformatf("package pick %0d", s), 128'(tage_pick(
            expect_rsp.meta, s, expect_rsp.bim_pred[s], expect_rsp.bim_hyst[s])),
            128'(expect_rsp.pick[s]));
    end
    check("bimodal rdata_valid", 128'(bim_rsp.rdata_valid), 128'(expect_bim_valid));
    if (expect_bim_valid) begin
      check("bimodal rdata_row", 128'(bim_rsp.rdata_row), 128'(expect_bim_row));
      check("bimodal rdata pred", 128'(bim_rsp.pred), 128'(expect_bim_pred));
      check("bimodal rdata hyst", 128'(bim_rsp.hyst), 128'(expect_bim_hyst));
    end
    for (int t = 0; t < TageTables; t++) begin
      check($sformatf("table %0d rdata_valid", t), 128'(tage_rsp[t].rdata_valid),
            128'(expect_tage_valid[t]));
      if (expect_tage_valid[t]) begin
        check($sformatf("table %0d rdata_row", t), 128'(tage_rsp[t].rdata_row),
              128'(expect_tage_row[t]));
        check($sformatf("table %0d rdata", t), 128'(tage_rsp[t].rdata), 128'(expect_tage_line[t]));
      end
    end
  endtask

  // Check the grants and events of this cycle, apply its writes and predict the next outputs
  // A filtered read takes no part in the grants and returns nothing. It is made only while filter
  // is clear, in each array that grants no training access in the cycle.
  task automatic step_model(logic own_sweep);
    logic reading;
    logic open;
    logic used;
    logic bim_made;
    logic [TageTables-1:0] tage_made;
    sram_row_t bim_rd_row;
    logic bim_gnt;
    logic bim_read;
    logic bim_write;
    logic [TageTables-1:0] tage_gnt;
    logic [TageTables-1:0] tage_read;
    logic [TageTables-1:0] tage_write;
    tage_row_t rd_row;
    int unsigned reads;
    int unsigned writes;
    tage_entry_t swept;

    reading = rd_valid && enable && !own_sweep;
    open = reading && rd_filtered && !filter;
    used = reading && !rd_filtered;
    bim_rd_row = sram_row_t'(bim_block_of(rd_pc) >> 4);

    // Grants from the port rules
    bim_gnt = enable && !own_sweep && (!used || (bim_req.write && bim_req.row == bim_rd_row));
    bim_read = bim_req.valid && !bim_req.write && bim_gnt;
    bim_write = bim_req.valid && bim_req.write && bim_gnt;
    bim_made = used || (open && !bim_read && !bim_write);
    if (bim_req.valid) begin
      check("bimodal gnt", 128'(bim_rsp.gnt), 128'(bim_gnt));
      count_refused += int'(!bim_gnt);
    end
    reads  = 0;
    writes = 0;
    for (int t = 0; t < TageTables; t++) begin
      rd_row = tage_row_of(rd_pc, rd_ckpt, t);
      tage_gnt[t] = enable && !own_sweep &&
          (!used || rd_row[TageIdxBits-1] != tage_req[t].row[TageIdxBits-1] ||
           (tage_req[t].write && tage_req[t].row == rd_row));
      tage_read[t] = tage_req[t].valid && !tage_req[t].write && tage_gnt[t];
      tage_write[t] = tage_req[t].valid && tage_req[t].write && tage_gnt[t];
      tage_made[t] = used || (open && !tage_read[t] && !tage_write[t]);
      if (tage_req[t].valid) begin
        check($sformatf("table %0d gnt", t), 128'(tage_rsp[t].gnt), 128'(tage_gnt[t]));
        count_refused += int'(!tage_gnt[t]);
      end
      reads += int'(tage_made[t] && !(tage_write[t] && tage_req[t].row == rd_row)) +
          int'(tage_read[t]);
      writes += int'(tage_write[t]);
      count_tage_bypass += int'(used && tage_write[t] && tage_req[t].row == rd_row);
      count_tage_train_reads += int'(tage_read[t]);
      count_both_halves += int'(reading && tage_req[t].valid && tage_gnt[t] &&
                                tage_req[t].row[TageIdxBits-1] != rd_row[TageIdxBits-1]);
      count_filtered_writes += int'(reading && rd_filtered && tage_write[t] &&
                                    tage_req[t].row == rd_row);
      count_filtered_yielded += int'(reading && rd_filtered && tage_req[t].valid &&
                                     rd_row[TageIdxBits-1] == tage_req[t].row[TageIdxBits-1] &&
                                     !(tage_req[t].write && tage_req[t].row == rd_row));
      count_filtered_bumped += int'(open && !tage_made[t]);
    end
    count_filtered_made += int'(open && bim_made);
    count_filtered_skipped += int'(reading && rd_filtered && filter);
    count_filtered_bumped += int'(open && !bim_made);
    count_bim_bypass += int'(used && bim_write);
    count_bim_train_reads += int'(bim_read);
    count_reads += int'(reading);

    // Trace and counted events
    check("bimodal wr_valid", 128'(wr_valid), 128'(bim_write));
    if (bim_write) begin
      check("bimodal wr_row", 128'(wr_row), 128'(bim_req.row));
      check("bimodal wr_pred", 128'(wr_pred), 128'(bim_req.pred));
      check("bimodal wr_hyst", 128'(wr_hyst), 128'(bim_req.hyst));
    end
    check("bimodal read_count", 128'(read_count),
          128'((bim_made && !bim_write) || bim_read ? 2 : 0));
    check("bimodal write_count", 128'(write_count), 128'(bim_write ? 2 : 0));
    check("tage_wr_valid", 128'(tage_wr_valid), 128'(tage_write));
    for (int t = 0; t < TageTables; t++) begin
      if (tage_write[t]) begin
        check($sformatf("table %0d wr_aging", t), 128'(tage_wr_aging[t]), 128'(tage_req[t].aging));
        check($sformatf("table %0d wr_row", t), 128'(tage_wr_row[t]), 128'(tage_req[t].row));
        check($sformatf("table %0d wr_data", t), 128'(tage_wr_data[t]), 128'(tage_req[t].wdata));
      end
    end
    check("tage_read_count", 128'(tage_read_count), 128'(reads));
    check("tage_write_count", 128'(tage_write_count), 128'(writes));

    // Writes of the cycle
    swept = '{tag: '0, ctr: 3'd3, u: '0};
    if (own_sweep) begin
      bim_pred_mem[sweep.row] = '0;
      bim_hyst_mem[sweep.row] = '1;
      for (int t = 0; t < TageTables; t++) begin
        for (int h = 0; h < 2; h++) begin
          tage_mem[t][{1'(h), sweep.row}] = {swept, swept};
        end
      end
    end
    if (bim_write) begin
      bim_pred_mem[bim_req.row] = bim_req.pred;
      bim_hyst_mem[bim_req.row] = bim_req.hyst;
    end
    for (int t = 0; t < TageTables; t++) begin
      if (tage_write[t]) begin
        tage_mem[t][tage_req[t].row] = tage_req[t].wdata;
      end
    end

    // Reads of the cycle, which see its writes
    expect_rsp = used ? model_read(rd_pc, rd_ckpt) : '0;
    expect_bim_valid = used || bim_read;
    expect_bim_row = bim_read ? bim_req.row : bim_rd_row;
    expect_bim_pred = bim_pred_mem[expect_bim_row];
    expect_bim_hyst = bim_hyst_mem[expect_bim_row];
    for (int t = 0; t < TageTables; t++) begin
      expect_tage_valid[t] = used || tage_read[t];
      expect_tage_row[t]   = tage_read[t] ? tage_req[t].row : tage_row_of(rd_pc, rd_ckpt, t);
      expect_tage_line[t]  = tage_mem[t][expect_tage_row[t]];
    end

    // Provider statistics
    if (used) begin
      for (int s = 0; s < 2; s++) begin
        count_provider[expect_rsp.pick[s].provider]++;
        count_use_alt += int'(expect_rsp.pick[s].use_alt);
        count_alt_table += int'(expect_rsp.pick[s].alt != 0);
        count_hits += int'(expect_rsp.meta.hit[s] != 0);
      end
    end
  endtask

  // Idle outputs while in reset
  task automatic check_in_reset();
    check("rsp in reset", 128'(rsp != '0), 128'(0));
    check("bimodal rdata_valid in reset", 128'(bim_rsp.rdata_valid), 128'(0));
    for (int t = 0; t < TageTables; t++) begin
      check($sformatf("table %0d rdata_valid in reset", t), 128'(tage_rsp[t].rdata_valid), 128'(0));
    end
  endtask

  // One clock of random traffic, or of a sweep when sweep_row is not negative
  task automatic traffic_cycle(profile_t prof, int sweep_row, logic other_sweep, logic forced);
    logic own_sweep;
    int unsigned pick;
    @(negedge clk);
    if (expect_known) begin
      check_registered();
    end

    // Drive the inputs
    idle_inputs();
    enable = forced || !chance(prof.turn_off);
    if (sweep_row >= 0) begin
      sweep.valid = 1'b1;
      sweep.row = sram_row_t'(sweep_row);
      sweep.mask.tage = 1'b1;
      sweep.mask.btb = chance(50);
    end else if (other_sweep) begin
      sweep.valid = 1'b1;
      sweep.row = sram_row_t'(rand64());
      sweep.mask = ol_struct_mask_t'(rand64());
      sweep.ctx_only = 1'b1;
      sweep.phase = 1'(rand64());
      sweep.ctx = ctx_id_t'(rand64());
      if (chance(50)) begin
        sweep.mask.tage = 1'b0;
        sweep.ctx_only  = 1'(rand64());
      end
    end
    own_sweep = sweep.valid && sweep.mask.tage && !sweep.ctx_only;
    if (!own_sweep) begin
      pick = rand_below(PoolSize);
      rd_valid = forced || chance(prof.read);
      rd_pc = chance(85) ? pool_pc[pick] : pc_t'(rand64());
      rd_ckpt = chance(85) ? pool_ckpt[pick] : random_ckpt();
      rd_filtered = chance(prof.filtered);
    end
    filter = chance(50);
    bim_req = random_bim_req(prof, rd_valid && enable && !own_sweep,
                             sram_row_t'(bim_block_of(rd_pc) >> 4));
    for (int t = 0; t < TageTables; t++) begin
      tage_req[t] = random_tage_req(prof, t, rd_valid && enable && !own_sweep,
                                    tage_row_of(rd_pc, rd_ckpt, t));
      if (forced) begin
        tage_req[t].valid = 1'b1;
      end
    end
    if (forced) begin
      bim_req.valid = 1'b1;
    end

    // Settle, then check and step the model
    #1;
    step_model(own_sweep);
    expect_known = 1'b1;

    // Replace a pool block now and then
    if (chance(2)) begin
      pick = rand_below(PoolSize);
      pool_pc[pick] = pc_t'(rand64());
      pool_ckpt[pick] = random_ckpt();
    end
  endtask

  // Full sweep of every row, as after reset and for a flush
  task automatic full_sweep(profile_t prof);
    for (int r = 0; r < int'(SweepRows); r++) begin
      traffic_cycle(prof, r, 1'b0, 1'b0);
    end
    count_sweeps++;
  endtask

  // Reset in mid-traffic, checked while held, followed by the sweep and a busy first cycle
  task automatic reset_cycle(profile_t prof, int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    for (int i = 0; i < int'(length); i++) begin
      #1;
      check_in_reset();
      @(negedge clk);
    end
    rst_n = 1'b1;
    expect_rsp = '0;
    expect_bim_valid = 1'b0;
    expect_tage_valid = '0;
    expect_known = 1'b1;
    count_resets++;
    full_sweep(prof);
    traffic_cycle(prof, -1, 1'b0, 1'b1);
  endtask

  // Run one seed
  task automatic run(int unsigned number, profile_t prof, longint unsigned seed);
    int unsigned cycle;
    int unsigned next_report;
    rng_state = seed;
    errors = 0;
    checks = 0;
    count_reads = 0;
    count_bim_bypass = 0;
    count_tage_bypass = 0;
    count_bim_train_reads = 0;
    count_tage_train_reads = 0;
    count_both_halves = 0;
    count_refused = 0;
    count_hits = 0;
    count_use_alt = 0;
    count_alt_table = 0;
    count_sweeps = 0;
    count_other_sweeps = 0;
    count_resets = 0;
    count_filtered_made = 0;
    count_filtered_skipped = 0;
    count_filtered_writes = 0;
    count_filtered_yielded = 0;
    count_filtered_bumped = 0;
    count_provider = '{default: 0};
    for (int p = 0; p < int'(PoolSize); p++) begin
      pool_pc[p]   = pc_t'(rand64());
      pool_ckpt[p] = random_ckpt();
    end
    $display("run %0d (%s, seed %0h): starting", number, prof.name, seed);

    // Start from reset and the reset sweep
    expect_known = 1'b0;
    reset_cycle(prof, 2 + rand_below(3));

    cycle = 0;
    next_report = 4000;
    while (cycle < Cycles) begin
      if (chance(prof.reset) && chance(10)) begin
        reset_cycle(prof, 1 + rand_below(3));
        cycle += SweepRows;
      end else if (chance(prof.sweep) && chance(5)) begin
        full_sweep(prof);
        cycle += SweepRows;
      end else begin
        traffic_cycle(prof, -1, chance(prof.other_sweep), 1'b0);
        count_other_sweeps += int'(sweep.valid);
        cycle++;
      end
      if (cycle >= next_report) begin
        $display("  %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
        next_report += 4000;
      end
    end
    @(negedge clk);
    check_registered();

    $display("run %0d (%s): %0d checks, %0d errors", number, prof.name, checks, errors);
    $display("  %0d prediction reads, %0d bimodal and %0d tagged bypasses", count_reads,
             count_bim_bypass, count_tage_bypass);
    $display("  %0d bimodal and %0d tagged training reads, %0d accesses beside a prediction read",
             count_bim_train_reads, count_tage_train_reads, count_both_halves);
    $display("  %0d requests refused, %0d sweeps, %0d other sweep cycles, %0d resets",
             count_refused, count_sweeps, count_other_sweeps, count_resets);
    $display("  providers (bimodal, tables 1 to 6): %0d %0d %0d %0d %0d %0d %0d",
             count_provider[0], count_provider[1], count_provider[2], count_provider[3],
             count_provider[4], count_provider[5], count_provider[6]);
    $display("  %0d slots with a hit, %0d with a table alternate, %0d using the alternate",
             count_hits, count_alt_table, count_use_alt);
    $display("  filtered reads: %0d made, %0d skipped, %0d arrays skipped for training,",
             count_filtered_made, count_filtered_skipped, count_filtered_bumped);
    $display("  %0d same-row writes and %0d grants in the read half beside a filtered read",
             count_filtered_writes, count_filtered_yielded);

    // Require every filtered-read case
    check("filtered reads made", 128'(count_filtered_made != 0), 128'(1));
    check("filtered reads skipped", 128'(count_filtered_skipped != 0), 128'(1));
    check("same-row writes beside a filtered read", 128'(count_filtered_writes != 0), 128'(1));
    check("grants in the half of a filtered read", 128'(count_filtered_yielded != 0), 128'(1));
    check("arrays skipped for training", 128'(count_filtered_bumped != 0), 128'(1));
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
    for (int p = 0; p < Profiles; p++) begin
      for (int s = 0; s < 2; s++) begin
        run(number, profiles[p], 64'h9E3779B97F4A7C15 * (longint'(number) + 64'd1));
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
      $fatal(1, "direction predictor test failed");
    end
    $finish;
  end

endmodule
