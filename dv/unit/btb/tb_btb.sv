// BTB way prediction testbench

module tb_btb;
  import ol_pkg::*;

  localparam int unsigned CyclesPerProfile = 6000;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned PoolSets = 8;
  localparam int unsigned PoolBlocks = 6;
  localparam int unsigned HashPairs = 1000;

  typedef logic [BtbWays-1:0] way_mask_t;
  typedef logic [BtbWays-2:0] tree_t;

  // Way prediction modes of a profile
  typedef enum int unsigned {
    WAYPRED_OFF,
    WAYPRED_ON,
    WAYPRED_MIXED
  } waypred_mode_t;

  // Random profiles, in percent per cycle or per request
  typedef struct {
    string name;
    waypred_mode_t waypred;
    int unsigned read;
    int unsigned pool_read;
    int unsigned train;
    int unsigned write;
    int unsigned same_set;
    int unsigned alloc;
    int unsigned cancel;
    int unsigned clear;
    int unsigned reset;
    int unsigned sweep;
    int unsigned filtered;
  } profile_t;

  localparam int unsigned Profiles = 8;
  profile_t profiles[Profiles];

  initial begin
    profiles[0] = '{"way prediction off", WAYPRED_OFF, 80, 90, 40, 60, 20, 50, 0, 0, 0, 0, 20};
    profiles[1] = '{"way prediction on", WAYPRED_ON, 80, 90, 40, 60, 20, 50, 20, 0, 0, 0, 20};
    profiles[2] = '{
        "way prediction toggled",
        WAYPRED_MIXED,
        80,
        85,
        40,
        60,
        20,
        50,
        20,
        0,
        0,
        0,
        20
    };
    profiles[3] = '{"writes to the read set", WAYPRED_ON, 90, 95, 80, 80, 60, 30, 20, 0, 0, 0, 20};
    profiles[4] = '{"sparse sets", WAYPRED_ON, 70, 50, 20, 70, 10, 80, 10, 1, 0, 0, 20};
    profiles[5] = '{"clears and resets", WAYPRED_MIXED, 80, 90, 40, 60, 20, 50, 20, 1, 1, 0, 20};
    profiles[6] = '{"context sweeps", WAYPRED_ON, 80, 90, 30, 60, 20, 50, 20, 0, 0, 4, 20};
    profiles[7] = '{
        "filtered micro-BTB hits",
        WAYPRED_MIXED,
        90,
        95,
        70,
        50,
        30,
        50,
        10,
        0,
        0,
        0,
        80
    };
  end

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Design ports
  logic enable;
  logic waypred;
  logic filter;
  logic clear;
  ol_sweep_t sweep;
  logic rd_valid;
  logic rd_filtered;
  btb_way_t rd_way;
  pc_t rd_pc;
  ctx_id_t rd_ctx;
  ol_btb_rsp_t rsp;
  logic touch_valid_in;
  btb_set_t touch_set_in;
  btb_way_t touch_way_in;
  logic way_hold;
  logic hold_cancel;
  ol_btb_upd_req_t upd_req;
  ol_btb_upd_rsp_t upd_rsp;
  logic region_hit;
  region_idx_t region_idx;
  logic region_write;
  logic wr_valid;
  btb_way_t wr_way;
  logic [3:0] read_count;
  logic write;

  // Open the BTB clock only where ol_ctl does, for reset, clears and sweeps
  // The unit adds its own accesses and settling cycles, and a skipped filtered read is no access,
  // so this checks that gating never changes a result.
  logic clk_en;

  assign clk_en = clear || sweep.valid || !rst_n;

  ol_btb dut (
      .clk_i         (clk),
      .clk_en_i      (clk_en),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .waypred_i     (waypred),
      .filter_i      (filter),
      .clear_i       (clear),
      .sweep_i       (sweep),
      .reclaim_i     (1'b0),
      .reclaim_ctx_i ('0),
      .rd_valid_i    (rd_valid),
      .rd_filtered_i (rd_filtered),
      .rd_way_i      (rd_way),
      .rd_pc_i       (rd_pc),
      .rd_ctx_i      (rd_ctx),
      .rsp_o         (rsp),
      .touch_valid_i (touch_valid_in),
      .touch_set_i   (touch_set_in),
      .touch_way_i   (touch_way_in),
      .way_hold_o    (way_hold),
      .hold_cancel_i (hold_cancel),
      .upd_req_i     (upd_req),
      .upd_rsp_o     (upd_rsp),
      .region_upper_i('0),
      .region_ctx_i  ('0),
      .region_hit_o  (region_hit),
      .region_idx_o  (region_idx),
      .region_write_o(region_write),
      .wr_valid_o    (wr_valid),
      .wr_way_o      (wr_way),
      .read_count_o  (read_count),
      .write_o       (write)
  );

  // ---------------------------------------------------------------------------------------------
  // Array model

  btb_entry_t mem[BtbSets][BtbWays];
  way_mask_t model_valid[BtbSets];
  tree_t model_tree[BtbSets];

  // Block in S2, with the ways its reads returned
  // A filtered block stands in for a micro-BTB hit on way, which the read neither compares nor
  // returns.
  typedef struct {
    logic valid;
    logic again;
    logic filtered;
    btb_way_t way;
    pc_t pc;
    ctx_id_t ctx;
    btb_set_t set;
    way_mask_t read_ways;
    way_mask_t other_ways;
    btb_entry_t first[BtbWays];
    btb_entry_t second[BtbWays];
  } block_t;

  block_t s2;

  // Row the training port returns in the next cycle
  logic expect_report;
  btb_set_t expect_report_set;

  // Written way and counts reported in the next cycle
  logic expect_write;
  btb_way_t expect_write_way;
  int unsigned expect_reads;

  // Blocks that reads and training writes share, several to a set
  pc_t pool_pc[PoolSets*PoolBlocks];

  // Counters
  int unsigned checks;
  int unsigned errors;
  int unsigned count_full_reads;
  int unsigned count_mru_reads;
  int unsigned count_low_reads;
  int unsigned count_empty_reads;
  int unsigned count_first_hits;
  int unsigned count_way_misses;
  int unsigned count_second_hits;
  int unsigned count_second_misses;
  int unsigned count_cancels;
  int unsigned count_touches;
  int unsigned count_victims;
  int unsigned count_first_bypass;
  int unsigned count_second_bypass;
  int unsigned count_train_reads;
  int unsigned count_refused;
  int unsigned count_complete_reports;
  int unsigned count_joined_reports;
  int unsigned count_resets;
  int unsigned count_clears;
  int unsigned count_sweeps;
  int unsigned count_filtered_skipped;
  int unsigned count_filtered_made;
  int unsigned count_filtered_unreserved;
  int unsigned count_filtered_yielded;
  int unsigned count_filtered_bumped;
  int unsigned count_filtered_other_way;
  int unsigned count_filtered_stale;
  int unsigned count_filtered_unclocked;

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

  // ---------------------------------------------------------------------------------------------
  // Rules of the specification

  // Point the tree bits on the path of a way away from it
  function automatic tree_t touch(tree_t tree, btb_way_t way);
    tree_t result;
    result = tree;
    result[0] = !way[1];
    if (way[1]) begin
      result[2] = !way[0];
    end else begin
      result[1] = !way[0];
    end
    return result;
  endfunction

  function automatic btb_way_t victim(tree_t tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  function automatic btb_way_t most_recent(tree_t tree);
    return !tree[0] ? {1'b1, !tree[2]} : {1'b0, !tree[1]};
  endfunction

  function automatic btb_way_t lowest(way_mask_t mask);
    for (int w = 0; w < BtbWays; w++) begin
      if (mask[w]) begin
        return btb_way_t'(w);
      end
    end
    return '0;
  endfunction

  function automatic int unsigned ones(way_mask_t mask);
    int unsigned total;
    total = 0;
    for (int w = 0; w < BtbWays; w++) begin
      total += int'(mask[w]);
    end
    return total;
  endfunction

  // Description of a hit entry, with the region table at its reset state
  function automatic blk_desc_t describe(btb_entry_t entry, pc_t pc);
    blk_desc_t  desc;
    slot_info_t slot [2];
    for (int s = 0; s < 2; s++) begin
      slot[s].valid = entry.slot[s].valid && (!entry.slot[s].far_target || entry.ctx == '0);
      slot[s].pos = entry.slot[s].pos;
      slot[s].kind = entry.slot[s].kind;
      slot[s].rvc = entry.slot[s].rvc;
      slot[s].target = {
        entry.slot[s].far_target ? upper_t'(0) : pc[VaddrBits-1:OffsetBits+1], entry.slot[s].offset
      };
    end
    desc = '0;
    desc.len = entry.len;
    if (slot[0].valid) begin
      desc.slot[0] = slot[0];
      if (slot[1].valid) begin
        desc.slot[1] = slot[1];
      end
    end else if (slot[1].valid) begin
      desc.slot[0] = slot[1];
    end
    return desc;
  endfunction

  function automatic blk_desc_t miss_desc();
    blk_desc_t desc;
    desc = '0;
    desc.len = blk_len_t'(BlockParcels);
    return desc;
  endfunction

  // Each way of a block takes the data of the read that covered it
  function automatic btb_entry_t block_entry(block_t blk, int w);
    return (blk.again && blk.other_ways[w]) ? blk.second[w] : blk.first[w];
  endfunction

  // Lowest way of a mask that is valid and matches the block
  function automatic int lowest_hit(block_t blk, way_mask_t ways);
    btb_entry_t entry;
    for (int w = 0; w < BtbWays; w++) begin
      entry = block_entry(blk, w);
      if (ways[w] && model_valid[blk.set][w] && entry.tag == btb_tag_of(
              blk.pc
          ) && entry.ctx == blk.ctx) begin
        return w;
      end
    end
    return -1;
  endfunction

  // Check that two block starts share a set and not a tag
  task automatic check_own_tags(pc_t first, pc_t second);
    logic same_set;
    logic same_tag;
    same_set = btb_set_of(first) == btb_set_of(second);
    same_tag = btb_tag_of(first) == btb_tag_of(second);
    check($sformatf("set of %0h and %0h", {first, 1'b0}, {second, 1'b0}), 128'(same_set), 1);
    check($sformatf("tag of %0h and %0h", {first, 1'b0}, {second, 1'b0}), 128'(same_tag), 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  function automatic pc_t pool_block(btb_set_t set);
    pc_t pc;
    pc = pc_t'(rand64());
    pc[BtbSetBits:1] = set ^ pc[2*BtbSetBits:BtbSetBits+1];
    return pc;
  endfunction

  function automatic btb_entry_t random_entry(pc_t pc);
    btb_entry_t entry;
    entry = btb_entry_t'(BtbEntryBits'({rand64(), rand64()}));
    entry.tag = btb_tag_of(pc);
    entry.ctx = chance(80) ? ctx_id_t'(0) : ctx_id_t'(1);
    for (int s = 0; s < 2; s++) begin
      entry.slot[s].valid = chance(80);
    end
    return entry;
  endfunction

  task automatic idle_inputs();
    enable = 1'b1;
    waypred = 1'b0;
    filter = 1'b0;
    clear = 1'b0;
    sweep = '0;
    rd_valid = 1'b0;
    rd_filtered = 1'b0;
    rd_way = '0;
    touch_valid_in = 1'b0;
    touch_set_in = '0;
    touch_way_in = '0;
    rd_pc = '0;
    rd_ctx = '0;
    hold_cancel = 1'b0;
    upd_req = '0;
  endtask

  task automatic model_reset();
    for (int s = 0; s < BtbSets; s++) begin
      model_valid[s] = '0;
      model_tree[s]  = '0;
    end
    s2 = '{default: '0};
    expect_report = 1'b0;
    expect_report_set = '0;
    expect_write = 1'b0;
    expect_write_way = '0;
    expect_reads = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // One cycle: drive, check and step the model

  task automatic run_cycle(profile_t prof);
    logic first_cycle;
    int hit_way;
    logic final_stage;
    logic hold;
    logic second_may;
    logic fire;
    logic launch;
    btb_set_t rd_set;
    way_mask_t valid_ways;
    btb_way_t pred_way;
    way_mask_t read_ways;
    way_mask_t other_ways;
    logic gnt;
    logic train_read;
    logic train_write;
    btb_way_t write_way;
    tree_t write_tree;
    int unsigned reads;
    logic [1:0][BtbWays-1:0] read_macros;
    logic touch_valid;
    btb_way_t touch_way;
    block_t next;
    int unsigned pick;
    int copy_way;
    logic yielded;
    logic filtered_made;

    idle_inputs();

    // Check the way and counts of the last cycle
    check("read_count", 128'(read_count), 128'(expect_reads));
    check("write", 128'(write), 128'(expect_write));
    if (expect_write) begin
      check("wr_way", 128'(wr_way), 128'(expect_write_way));
    end

    // Check the row returned for the reads of the last cycle
    check("rdata_valid", 128'(upd_rsp.rdata_valid), 128'(expect_report));
    if (expect_report && upd_rsp.rdata_valid) begin
      check("rdata_set", 128'(upd_rsp.rdata_set), 128'(expect_report_set));
      check("rvalid", 128'(upd_rsp.rvalid), 128'(model_valid[expect_report_set]));
      for (int w = 0; w < BtbWays; w++) begin
        if (model_valid[expect_report_set][w]) begin
          check($sformatf("rdata way %0d", w), 128'(upd_rsp.rdata[w]),
                128'(mem[expect_report_set][w]));
        end
      end
    end

    // Decide the S2 stage from the reads already made
    first_cycle = s2.valid && !s2.again;
    hit_way = -1;
    hold = 1'b0;
    if (s2.valid && !s2.filtered) begin
      hit_way = lowest_hit(s2, s2.again ? (s2.read_ways | s2.other_ways) : s2.read_ways);
      hold = first_cycle && hit_way < 0 && s2.other_ways != '0;
    end
    final_stage = s2.valid && !hold;
    second_may = first_cycle && !s2.filtered && s2.other_ways != '0;

    // Drive S1, never during a hold
    waypred = prof.waypred == WAYPRED_ON || (prof.waypred == WAYPRED_MIXED && chance(50));
    if (!hold && chance(prof.read)) begin
      rd_valid = 1'b1;
      pick = rand_below(PoolSets * PoolBlocks);
      rd_pc = chance(prof.pool_read) ? pool_pc[pick] : pc_t'(rand64());
      rd_ctx = chance(85) ? ctx_id_t'(0) : ctx_id_t'(1);
    end
    hold_cancel = hold && chance(prof.cancel);

    // Drive training, often at the set being read
    if (chance(prof.train)) begin
      pick = rand_below(PoolSets * PoolBlocks);
      upd_req.valid = 1'b1;
      upd_req.write = chance(prof.write);
      upd_req.set = btb_set_of(pool_pc[pick]);
      if (rd_valid && chance(prof.same_set)) begin
        upd_req.set = btb_set_of(rd_pc);
      end else if (second_may && chance(prof.same_set)) begin
        upd_req.set = s2.set;
      end
      upd_req.alloc = chance(prof.alloc);
      upd_req.way   = btb_way_t'(rand64());
      upd_req.entry = random_entry(pool_pc[pick]);
    end

    // Stand in for a micro-BTB hit on a valid way that holds the block
    // A write offered to the set makes the hit read the BTB as a miss would.
    copy_way = -1;
    if (rd_valid && chance(prof.filtered)) begin
      for (int w = BtbWays - 1; w >= 0; w--) begin
        if (model_valid[btb_set_of(
                rd_pc
            )][w] && mem[btb_set_of(
                rd_pc
            )][w].tag == btb_tag_of(
                rd_pc
            ) && mem[btb_set_of(
                rd_pc
            )][w].ctx == rd_ctx) begin
          copy_way = w;
        end
      end
    end
    if (copy_way >= 0 && upd_req.valid && upd_req.write && upd_req.set == btb_set_of(rd_pc)) begin
      copy_way = -1;
      count_filtered_stale++;
    end
    if (copy_way >= 0) begin
      rd_filtered = 1'b1;
      rd_way = btb_way_t'(copy_way);
    end
    filter = chance(50);

    // Touch the copied way in the S2 cycle of a filtered block
    touch_valid_in = s2.valid && s2.filtered;
    touch_set_in = s2.set;
    touch_way_in = s2.way;

    // Predict the S1 way from the state at the start of the cycle
    fire = rd_valid && enable;
    rd_set = btb_set_of(rd_pc);
    valid_ways = model_valid[rd_set];
    pred_way = valid_ways[most_recent(model_tree[rd_set])] ? most_recent(model_tree[rd_set]) :
        lowest(valid_ways);
    if (rd_filtered) begin
      pred_way = rd_way;
    end
    if (!waypred) begin
      read_ways  = '1;
      other_ways = '0;
    end else if (valid_ways == '0) begin
      read_ways  = '0;
      other_ways = '0;
    end else begin
      read_ways  = way_mask_t'(1) << pred_way;
      other_ways = valid_ways & ~read_ways;
    end
    launch = fire && read_ways != '0;

    // Grant training outside the halves that prediction reads or may read
    // A filtered read takes no part, so training is granted as if S1 were idle.
    gnt = 1'b1;
    if (launch && !rd_filtered && upd_req.set[BtbSetBits-1] == rd_set[BtbSetBits-1] &&
        !(upd_req.write && upd_req.set == rd_set)) begin
      gnt = 1'b0;
    end
    if (second_may && upd_req.set[BtbSetBits-1] == s2.set[BtbSetBits-1] &&
        !(upd_req.write && upd_req.set == s2.set)) begin
      gnt = 1'b0;
    end
    train_read = upd_req.valid && !upd_req.write && gnt;
    train_write = upd_req.valid && upd_req.write && gnt;
    yielded = launch && rd_filtered && upd_req.valid && gnt &&
        upd_req.set[BtbSetBits-1] == rd_set[BtbSetBits-1] &&
        !(upd_req.write && upd_req.set == rd_set);

    // Make a filtered read only with CTRL.FILTER clear and no training access in its cycle
    filtered_made = launch && rd_filtered && !filter && !train_read && !train_write;

    // Touch the hit way of a final S2 cycle, or the copied way, then pick the written way
    touch_valid = (final_stage && hit_way >= 0) || (s2.valid && s2.filtered);
    touch_way = s2.filtered ? s2.way : btb_way_t'(hit_way);
    write_tree = model_tree[upd_req.set];
    if (touch_valid && s2.set == upd_req.set) begin
      write_tree = touch(write_tree, touch_way);
    end
    if (!upd_req.alloc) begin
      write_way = upd_req.way;
    end else if (model_valid[upd_req.set] != '1) begin
      write_way = lowest(~model_valid[upd_req.set]);
    end else begin
      write_way = victim(write_tree);
      count_victims += int'(train_write);
    end

    // Find the macros read, a way written in its read cycle counts as a write
    read_macros = '0;
    if ((launch && !rd_filtered) || filtered_made) begin
      read_macros[rd_set[BtbSetBits-1]] = read_ways;
      if (!rd_filtered && train_write && upd_req.set == rd_set && read_ways[write_way]) begin
        read_macros[rd_set[BtbSetBits-1]][write_way] = 1'b0;
        count_first_bypass++;
      end
    end
    if (hold) begin
      read_macros[s2.set[BtbSetBits-1]] = s2.other_ways;
      if (train_write && upd_req.set == s2.set && s2.other_ways[write_way]) begin
        read_macros[s2.set[BtbSetBits-1]][write_way] = 1'b0;
        count_second_bypass++;
      end
    end
    if (train_read) begin
      read_macros[upd_req.set[BtbSetBits-1]] = '1;
    end
    reads = ones(read_macros[0]) + ones(read_macros[1]);

    #1;

    // Check the S2 result and the hold
    check("way_hold", 128'(way_hold), 128'(hold));
    if (s2.valid) begin
      check("rsp hit", 128'(rsp.hit), 128'(final_stage && hit_way >= 0));
      if (!s2.filtered) begin
        check("rsp set", 128'(rsp.set), 128'(s2.set));
      end
      if (final_stage && hit_way >= 0) begin
        check("rsp way", 128'(rsp.way), 128'(hit_way));
        check("rsp desc", 128'(rsp.desc), 128'(describe(block_entry(s2, hit_way), s2.pc)));
      end else begin
        check("rsp miss desc", 128'(rsp.desc), 128'(miss_desc()));
      end
    end

    // Check the training port and the events
    if (upd_req.valid) begin
      check("gnt", 128'(upd_rsp.gnt), 128'(gnt));
      count_refused += int'(!gnt);
    end
    check("way macros read", 128'(8'(dut.sram_req & ~dut.sram_we)), 128'(read_macros));
    check("wr_valid", 128'(wr_valid), 128'(train_write));
    expect_reads = reads;
    expect_write = train_write;
    expect_write_way = write_way;

    // Count the cases seen
    if (fire && rd_filtered) begin
      count_filtered_skipped += int'(filter);
      count_filtered_made += int'(filtered_made);
      count_filtered_bumped += int'(launch && !filter && (train_read || train_write));
      count_filtered_unclocked += int'(!(clk_en || dut.access || dut.access_q || dut.access_prev_q));
      count_filtered_other_way += int'(waypred && valid_ways[most_recent(
          model_tree[rd_set]
      )] && most_recent(
          model_tree[rd_set]
      ) != rd_way);
    end
    count_filtered_unreserved += int'(s2.valid && s2.filtered && s2.other_ways != '0 &&
                                      upd_req.valid && gnt && !launch &&
                                      upd_req.set[BtbSetBits-1] == s2.set[BtbSetBits-1]);
    count_filtered_yielded += int'(yielded);
    if (fire) begin
      if (!waypred) begin
        count_full_reads++;
      end else if (valid_ways == '0) begin
        count_empty_reads++;
      end else if (valid_ways[most_recent(model_tree[rd_set])]) begin
        count_mru_reads++;
      end else begin
        count_low_reads++;
      end
    end
    if (s2.valid && !s2.again && hit_way >= 0) begin
      count_first_hits++;
    end
    count_way_misses += int'(hold);
    count_cancels += int'(hold_cancel);
    if (s2.again) begin
      count_second_hits += int'(hit_way >= 0);
      count_second_misses += int'(hit_way < 0);
    end
    count_touches += int'(touch_valid);
    count_train_reads += int'(train_read);

    // Apply the touch and the write at the end of the cycle
    if (touch_valid) begin
      model_tree[s2.set] = touch(model_tree[s2.set], touch_way);
    end
    if (train_write) begin
      mem[upd_req.set][write_way] = upd_req.entry;
      model_valid[upd_req.set][write_way] = 1'b1;
      model_tree[upd_req.set] = touch(write_tree, write_way);
    end

    // Return a training read, a read of every valid way or a second read, never a filtered read
    expect_report = train_read || (launch && other_ways == '0 && !rd_filtered) || hold;
    if (train_read) begin
      expect_report_set = upd_req.set;
    end else if (launch && other_ways == '0 && !rd_filtered) begin
      expect_report_set = rd_set;
      count_complete_reports++;
    end else if (hold) begin
      expect_report_set = s2.set;
      count_joined_reports++;
    end

    // Advance the reads, each returning the array after the writes of its cycle
    next = '{default: '0};
    if (hold) begin
      next = s2;
      next.again = 1'b1;
      next.valid = !hold_cancel;
      for (int w = 0; w < BtbWays; w++) begin
        next.second[w] = mem[s2.set][w];
      end
    end else if (fire) begin
      next.valid = 1'b1;
      next.filtered = rd_filtered;
      next.way = rd_way;
      next.pc = rd_pc;
      next.ctx = rd_ctx;
      next.set = rd_set;
      next.read_ways = read_ways;
      next.other_ways = other_ways;
      for (int w = 0; w < BtbWays; w++) begin
        next.first[w] = mem[rd_set][w];
      end
    end
    s2 = next;
  endtask

  // Compare the valid bits and trees in flops with the model
  task automatic check_state();
    for (int s = 0; s < BtbSets; s++) begin
      if (dut.valid_q[s] !== model_valid[s] || dut.plru_q[s] !== model_tree[s]) begin
        check($sformatf("valid and tree of set %0d", s), 128'({dut.valid_q[s], dut.plru_q[s]}),
              128'({model_valid[s], model_tree[s]}));
      end
    end
  endtask

  // Clear the valid bits and trees with the pipeline drained
  task automatic run_clear();
    idle_inputs();
    clear = 1'b1;
    @(posedge clk);
    for (int s = 0; s < BtbSets; s++) begin
      model_valid[s] = '0;
      model_tree[s]  = '0;
    end
    expect_report = 1'b0;
    expect_write  = 1'b0;
    expect_reads  = 0;
    count_clears++;
    @(negedge clk);
    idle_inputs();
  endtask

  // Sweep out one context ID with the pipeline drained, which leaves trees pointing at
  // invalid ways
  task automatic run_context_sweep(ctx_id_t victim_ctx);
    for (int r = 0; r < SramRows; r++) begin
      for (int phase = 0; phase < 2; phase++) begin
        idle_inputs();
        sweep.valid = 1'b1;
        sweep.mask.btb = 1'b1;
        sweep.row = sram_row_t'(r);
        sweep.ctx_only = 1'b1;
        sweep.phase = 1'(phase);
        sweep.ctx = victim_ctx;
        #1;
        check("read_count in a sweep", 128'(read_count), 128'(expect_reads));
        check("write in a sweep", 128'(write), 128'(expect_write));
        expect_reads = 0;
        expect_write = 1'b0;
        @(negedge clk);
      end
      for (int h = 0; h < 2; h++) begin
        for (int w = 0; w < BtbWays; w++) begin
          if (mem[{1'(h), sram_row_t'(r)}][w].ctx == victim_ctx) begin
            model_valid[{1'(h), sram_row_t'(r)}][w] = 1'b0;
          end
        end
      end
    end
    idle_inputs();
    expect_report = 1'b0;
    count_sweeps++;
  endtask

  // Reset in the middle of traffic, the arrays keep their contents
  task automatic run_reset();
    idle_inputs();
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    count_resets++;
  endtask

  task automatic run_profile(profile_t prof);
    int unsigned errors_before;
    logic sweep_due;
    sweep_due = 1'b0;
    errors_before = errors;
    $display("tb_btb: profile %s, %0d cycles", prof.name, CyclesPerProfile);
    for (int c = 0; c < CyclesPerProfile; c++) begin
      if (!s2.valid && chance(prof.clear)) begin
        run_clear();
      end
      if (prof.sweep != 0 && c % (CyclesPerProfile / prof.sweep) == 1) begin
        sweep_due = 1'b1;
      end
      if (sweep_due && !s2.valid) begin
        run_context_sweep(ctx_id_t'(count_sweeps % 2));
        sweep_due = 1'b0;
      end
      if (prof.reset != 0 && rand_below(1000) < prof.reset * 3) begin
        run_reset();
      end
      run_cycle(prof);
      @(negedge clk);
      check_state();
    end
    $display("tb_btb: profile %s done, %0d errors", prof.name, errors - errors_before);
  endtask

  // Fail when a case of the test plan was never reached
  task automatic require(string what, int unsigned count);
    $display("  %-34s %0d", what, count);
    if (count == 0) begin
      errors++;
      $display("  case never reached: %s", what);
    end
  endtask

  initial begin
    rng_state = 64'h5eed_b7b0_0000_0001 ^ 64'(OL_CFG.btb_sets);
    if ($test$plusargs("seed")) begin
      void'($value$plusargs("seed=%d", rng_state));
    end
    for (int s = 0; s < PoolSets; s++) begin
      btb_set_t set;
      set = btb_set_t'(rand64());
      set[BtbSetBits-1] = 1'(s);
      for (int b = 0; b < PoolBlocks; b++) begin
        pool_pc[s*PoolBlocks+b] = pool_block(set);
      end
    end

    // Fill the macros so that unread ways hold something
    for (int s = 0; s < BtbSets; s++) begin
      for (int w = 0; w < BtbWays; w++) begin
        mem[s][w] = '0;
      end
    end

    $display("tb_btb: reset");
    idle_inputs();
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Give every way of every macro a known row before the tests
    $display("tb_btb: writing every set through the training port");
    for (int s = 0; s < BtbSets; s++) begin
      for (int w = 0; w < BtbWays; w++) begin
        idle_inputs();
        upd_req.valid = 1'b1;
        upd_req.write = 1'b1;
        upd_req.set = btb_set_t'(s);
        upd_req.way = btb_way_t'(w);
        upd_req.entry = random_entry(pool_block(btb_set_t'(s)));
        mem[s][w] = upd_req.entry;
        @(negedge clk);
      end
    end
    run_clear();
    check_state();

    for (int p = 0; p < Profiles; p++) begin
      run_profile(profiles[p]);
    end

    // Check the tags of different starts in one set and one 4 MiB region
    $display("tb_btb: blocks of one set and one region have their own tags");
    check_own_tags(pc_t'(39'h87e5c6 >> 1), pc_t'(39'h83abe0 >> 1));
    for (int i = 0; i < HashPairs; i++) begin
      pc_t first;
      pc_t second;
      first = pc_t'(rand64());
      second = first;
      second[21:10] = 12'(rand64());
      second[BtbSetBits:1] = btb_set_of(first) ^ second[2*BtbSetBits:BtbSetBits+1];
      if (second != first) begin
        check_own_tags(first, second);
      end
    end

    $display("tb_btb: cases");
    require("reads with way prediction off", count_full_reads);
    require("predicted reads of the MRU way", count_mru_reads);
    require("predicted reads of the lowest way", count_low_reads);
    require("reads of an empty set", count_empty_reads);
    require("hits in the first read", count_first_hits);
    require("way misses with a second read", count_way_misses);
    require("hits in the second read", count_second_hits);
    require("misses after the second read", count_second_misses);
    require("way misses ended by a flush", count_cancels);
    require("pseudo-LRU touches", count_touches);
    require("allocations to the tree victim", count_victims);
    require("writes into a first read", count_first_bypass);
    require("writes into a second read", count_second_bypass);
    require("training reads", count_train_reads);
    require("training requests refused", count_refused);
    require("rows of a read of every valid way", count_complete_reports);
    require("rows joined from two reads", count_joined_reports);
    require("clears", count_clears);
    require("resets in traffic", count_resets);
    require("context sweeps", count_sweeps);
    require("filtered reads skipped", count_filtered_skipped);
    require("filtered reads made", count_filtered_made);
    require("filtered reads off the MRU way", count_filtered_other_way);
    require("training beside a filtered block in S2", count_filtered_unreserved);
    require("training granted in a filtered read's half", count_filtered_yielded);
    require("filtered reads skipped for training", count_filtered_bumped);
    require("micro-BTB hits read as misses", count_filtered_stale);
    require("filtered reads with the clock stopped", count_filtered_unclocked);

    if (errors == 0) begin
      $display("tb_btb: PASSED, %0d checks", checks);
    end else begin
      $display("tb_btb: FAILED, %0d errors in %0d checks", errors, checks);
      $fatal(1, "tb_btb failed");
    end
    $finish;
  end

endmodule
