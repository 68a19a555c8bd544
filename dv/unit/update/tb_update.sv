// Update engine unit testbench

module tb_update;
  import ol_pkg::*;

  localparam int unsigned QueueDepth = OL_CFG.update_queue;
  localparam int unsigned RandomCycles = 40000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Design ports
  ol_enable_t enable;
  ol_struct_mask_t discard;
  logic commit_valid;
  ol_update_t commit_upd;
  logic decode_valid;
  ol_update_t decode_upd;
  logic commit_drop;
  logic decode_drop;
  ol_btb_upd_req_t btb_req;
  ol_btb_upd_rsp_t btb_rsp;
  upper_t region_upper;
  ctx_id_t region_ctx;
  logic region_hit;
  region_idx_t region_idx;
  ol_bim_upd_req_t bim_req;
  ol_bim_upd_rsp_t bim_rsp;
  logic empty;
  logic [CtxIds-1:0] ctx_in_use;

  ol_update dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .discard_i     (discard),
      .commit_valid_i(commit_valid),
      .commit_i      (commit_upd),
      .decode_valid_i(decode_valid),
      .decode_i      (decode_upd),
      .commit_drop_o (commit_drop),
      .decode_drop_o (decode_drop),
      .btb_req_o     (btb_req),
      .btb_rsp_i     (btb_rsp),
      .region_upper_o(region_upper),
      .region_ctx_o  (region_ctx),
      .region_hit_i  (region_hit),
      .region_idx_i  (region_idx),
      .bim_req_o     (bim_req),
      .bim_rsp_i     (bim_rsp),
      .empty_o       (empty),
      .ctx_in_use_o  (ctx_in_use)
  );

  // ---------------------------------------------------------------------------------------------
  // Array models behind the training ports

  btb_entry_t btb_mem[BtbSets][BtbWays];
  logic [BtbWays-1:0] btb_vld[BtbSets];
  int btb_victim[BtbSets];
  region_entry_t region_mem[RegionEntries];
  int region_next;
  logic [BimRowBits-1:0] bim_pred_mem[SramRows];
  logic [BimHystRowBits-1:0] bim_hyst_mem[SramRows];

  // Percent of cycles in which prediction leaves each port free
  int btb_free_pct;
  int bim_free_pct;
  logic btb_free;
  logic bim_free;

  // Region lookup, first matching entry, else the next one in turn
  always_comb begin
    region_hit = 1'b0;
    region_idx = region_idx_t'(region_next);
    for (int i = RegionEntries - 1; i >= 0; i--) begin
      if (region_mem[i].upper == region_upper && region_mem[i].ctx == region_ctx) begin
        region_hit = 1'b1;
        region_idx = region_idx_t'(i);
      end
    end
  end

  // Grant a request in a free port cycle, return read rows one cycle later
  logic btb_rvalid_q;
  btb_entry_t [BtbWays-1:0] btb_rdata_q;
  logic [BtbWays-1:0] btb_rways_q;
  logic bim_rvalid_q;
  logic [BimRowBits-1:0] bim_rpred_q;
  logic [BimHystRowBits-1:0] bim_rhyst_q;

  always_comb begin
    btb_rsp.gnt = btb_req.valid && btb_free;
    btb_rsp.rdata_valid = btb_rvalid_q;
    btb_rsp.rdata = btb_rdata_q;
    btb_rsp.rvalid = btb_rways_q;
    bim_rsp.gnt = bim_req.valid && bim_free;
    bim_rsp.rdata_valid = bim_rvalid_q;
    bim_rsp.pred = bim_rpred_q;
    bim_rsp.hyst = bim_rhyst_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model of the queue

  typedef struct packed {
    ol_update_t upd;
    logic       btb_pend;
    logic       bim_pend;
  } model_entry_t;

  model_entry_t model_q[$];
  int passed;
  int failed;
  int btb_writes_seen;
  int bim_writes_seen;
  int drops_seen;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  function automatic logic [OffsetBits-1:0] offset_of(pc_t pc);
    return pc[OffsetBits:1];
  endfunction

  function automatic upper_t upper_part(pc_t pc);
    return pc[VaddrBits-1:OffsetBits+1];
  endfunction

  // Expected BTB write of one update, from the rules of the training section
  typedef struct packed {
    logic          hit;
    btb_way_t      way;
    btb_entry_t    entry;
    logic          region_write;
    region_idx_t   region_idx;
    region_entry_t region_entry;
  } btb_expect_t;

  function automatic btb_expect_t model_btb(ol_update_t upd);
    btb_expect_t exp;
    btb_set_t set;
    btb_slot_t list[$];
    btb_slot_t n;
    btb_entry_t base;
    bit new_kept;
    bit replaced;
    int at;
    bit lookup_hit;
    int lookup_idx;

    exp = '0;
    set = btb_set_of(upd.start);
    exp.hit = 1'b0;
    for (int w = 0; w < BtbWays; w++) begin
      if (!exp.hit && btb_vld[set][w] && btb_mem[set][w].tag == btb_tag_of(
              upd.start
          ) && btb_mem[set][w].ctx == upd.ctx) begin
        exp.hit = 1'b1;
        exp.way = btb_way_t'(w);
      end
    end
    if (exp.hit) begin
      base = btb_mem[set][exp.way];
    end else begin
      base = '0;
      base.tag = btb_tag_of(upd.start);
      base.ctx = upd.ctx;
      base.len = 16;
    end
    for (int s = 0; s < 2; s++) begin
      if (base.slot[s].valid) list.push_back(base.slot[s]);
    end

    n = '0;
    n.valid = 1'b1;
    n.pos = upd.new_pos;
    n.kind = upd.new_kind;
    n.rvc = upd.new_rvc;
    if (upd.new_kind != BR_RET && upd.new_kind != BR_RETCALL) begin
      n.offset = offset_of(upd.new_target);
      n.far_target = upper_part(upd.new_target) != upper_part(upd.start);
    end

    exp.entry = base;
    new_kept  = 1'b0;
    if (!upd.new_rvc && upd.new_pos == 15) begin
      btb_slot_t kept[$];
      foreach (list[i]) if (list[i].pos != 15) kept.push_back(list[i]);
      list = kept;
      exp.entry.len = 15;
    end else begin
      replaced = 1'b0;
      foreach (list[i]) begin
        if (list[i].pos == n.pos) begin
          list[i]  = n;
          replaced = 1'b1;
        end
      end
      if (!replaced) begin
        at = list.size();
        for (int i = list.size() - 1; i >= 0; i--) if (n.pos < list[i].pos) at = i;
        list.insert(at, n);
      end
      if (int'(n.pos) >= int'(base.len)) exp.entry.len = 16;
      if (list.size() == 3) begin
        exp.entry.len = blk_len_t'(list[2].pos);
        list.delete(2);
      end
      foreach (list[i]) if (list[i].pos == n.pos && list[i].kind == n.kind) new_kept = 1'b1;
    end

    // Look up the region of a far new branch, kept or not
    if (n.far_target && !(!upd.new_rvc && upd.new_pos == 15)) begin
      lookup_hit = 1'b0;
      lookup_idx = region_next;
      for (int i = RegionEntries - 1; i >= 0; i--) begin
        if (region_mem[i].upper == upper_part(upd.new_target) && region_mem[i].ctx == upd.ctx) begin
          lookup_hit = 1'b1;
          lookup_idx = i;
        end
      end
      if (new_kept)
        foreach (list[i]) if (list[i].pos == n.pos) list[i].region = region_idx_t'(lookup_idx);
      exp.region_write = !lookup_hit;
      exp.region_idx = region_idx_t'(lookup_idx);
      exp.region_entry.upper = upper_part(upd.new_target);
      exp.region_entry.ctx = upd.ctx;
    end

    exp.entry.slot = '0;
    foreach (list[i]) exp.entry.slot[i] = list[i];
    return exp;
  endfunction

  // Expected bimodal row after one update
  function automatic void model_bim(ol_update_t upd, output int row,
                                    output logic [BimRowBits-1:0] pred,
                                    output logic [BimHystRowBits-1:0] hyst);
    int index;
    int counter;
    row  = int'({bim_block_of(upd.start), 1'b0}) / BimRowBits;
    pred = bim_pred_mem[row];
    hyst = bim_hyst_mem[row];
    for (int s = 0; s < 2; s++) begin
      if (upd.cond_valid[s]) begin
        index   = int'({bim_block_of(upd.start), 1'b0}) + s;
        counter = 2 * int'(pred[index%BimRowBits]) + int'(hyst[(index%BimRowBits)/4]);
        if (upd.cond_taken[s]) counter = counter == 3 ? 3 : counter + 1;
        else counter = counter == 0 ? 0 : counter - 1;
        pred[index%BimRowBits] = counter[1];
        hyst[(index%BimRowBits)/4] = counter[0];
      end
    end
  endfunction

  function automatic int oldest_pending(bit btb);
    foreach (model_q[i]) begin
      if (btb ? model_q[i].btb_pend : model_q[i].bim_pend) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle checker and array behaviour

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      btb_rvalid_q <= 1'b0;
      bim_rvalid_q <= 1'b0;
    end else begin
      automatic logic [CtxIds-1:0] exp_in_use = '0;
      automatic bit commit_want;
      automatic bit commit_ok;
      automatic bit decode_ok;
      automatic bit btb_kill = discard.btb || !enable.btb;
      automatic bit bim_kill = discard.tage || !enable.tage;
      automatic int idx;

      // Check status against the entries held at the start of the cycle
      foreach (model_q[i]) exp_in_use[model_q[i].upd.ctx] = 1'b1;
      check(empty == (model_q.size() == 0), $sformatf(
            "empty %0b with %0d queued", empty, model_q.size()));
      check(ctx_in_use == exp_in_use, $sformatf("ctx in use %h, expected %h", ctx_in_use, exp_in_use
            ));

      // Check which arrivals fit
      commit_want = commit_valid && (commit_upd.new_valid || commit_upd.cond_valid != 0);
      commit_ok   = commit_want && model_q.size() < QueueDepth;
      decode_ok   = decode_valid && model_q.size() + int'(commit_ok) < QueueDepth;
      check(commit_drop == (commit_want && !commit_ok), "commit drop");
      check(decode_drop == (decode_valid && !decode_ok), "decode drop");
      drops_seen += int'(commit_drop) + int'(decode_drop);

      // Check and apply a BTB write
      if (btb_req.valid && btb_rsp.gnt && btb_req.write) begin
        automatic btb_expect_t exp;
        automatic btb_set_t set;
        automatic int way;
        btb_writes_seen++;
        check(!btb_kill, "BTB write while BTB work is discarded");
        idx = oldest_pending(1'b1);
        check(idx >= 0, "BTB write with no update waiting for one");
        if (idx >= 0) begin
          exp = model_btb(model_q[idx].upd);
          set = btb_set_of(model_q[idx].upd.start);
          check(btb_req.set == set, $sformatf("BTB write set %0d, expected %0d", btb_req.set, set));
          check(btb_req.alloc == !exp.hit, "BTB write alloc");
          if (exp.hit) check(btb_req.way == exp.way, "BTB write way");
          check(btb_req.entry == exp.entry, $sformatf(
                "BTB entry %h, expected %h", btb_req.entry, exp.entry));
          check(btb_req.region_write == exp.region_write, "region write");
          if (exp.region_write) begin
            check(btb_req.region_idx == exp.region_idx, "region index");
            check(btb_req.region_entry == exp.region_entry, "region entry");
          end
          model_q[idx].btb_pend = 1'b0;
        end
        set = btb_req.set;
        if (btb_req.alloc) begin
          way = -1;
          for (int w = BtbWays - 1; w >= 0; w--) if (!btb_vld[set][w]) way = w;
          if (way < 0) begin
            way = btb_victim[set];
            btb_victim[set] = (btb_victim[set] + 1) % BtbWays;
          end
        end else begin
          way = int'(btb_req.way);
        end
        btb_mem[set][way] = btb_req.entry;
        btb_vld[set][way] = 1'b1;
        if (btb_req.region_write) begin
          region_mem[btb_req.region_idx] = btb_req.region_entry;
          region_next = (region_next + 1) % RegionEntries;
        end
      end

      // Check and apply a bimodal write
      if (bim_req.valid && bim_rsp.gnt && bim_req.write) begin
        automatic int row;
        automatic logic [BimRowBits-1:0] pred;
        automatic logic [BimHystRowBits-1:0] hyst;
        bim_writes_seen++;
        check(!bim_kill, "bimodal write while bimodal work is discarded");
        idx = oldest_pending(1'b0);
        check(idx >= 0, "bimodal write with no update waiting for one");
        if (idx >= 0) begin
          model_bim(model_q[idx].upd, row, pred, hyst);
          check(int'(bim_req.row) == row, $sformatf(
                "bimodal row %0d, expected %0d", bim_req.row, row));
          check(bim_req.pred == pred && bim_req.hyst == hyst, $sformatf(
                "bimodal row data %h %h, expected %h %h", bim_req.pred, bim_req.hyst, pred, hyst));
          model_q[idx].bim_pend = 1'b0;
        end
        bim_pred_mem[bim_req.row] = bim_req.pred;
        bim_hyst_mem[bim_req.row] = bim_req.hyst;
      end

      // Return read rows in the next cycle
      btb_rvalid_q <= btb_req.valid && btb_rsp.gnt && !btb_req.write;
      if (btb_req.valid && btb_rsp.gnt && !btb_req.write) begin
        for (int w = 0; w < BtbWays; w++) begin
          btb_rdata_q[w] <= btb_mem[btb_req.set][w];
          btb_rways_q[w] <= btb_vld[btb_req.set][w];
        end
      end
      bim_rvalid_q <= bim_req.valid && bim_rsp.gnt && !bim_req.write;
      if (bim_req.valid && bim_rsp.gnt && !bim_req.write) begin
        bim_rpred_q <= bim_pred_mem[bim_req.row];
        bim_rhyst_q <= bim_hyst_mem[bim_req.row];
      end

      // Discard the work of switched-off or flushed arrays
      if (btb_kill) foreach (model_q[i]) model_q[i].btb_pend = 1'b0;
      if (bim_kill) foreach (model_q[i]) model_q[i].bim_pend = 1'b0;

      // Queue arrivals, commit first
      if (commit_ok) begin
        model_q.push_back('{upd: commit_upd, btb_pend: commit_upd.new_valid && !btb_kill,
                          bim_pend: commit_upd.cond_valid != 0 && !bim_kill});
      end
      if (decode_ok) begin
        model_q.push_back('{upd: decode_upd, btb_pend: !btb_kill, bim_pend: 1'b0});
      end

      // Retire finished entries from the head
      while (model_q.size() > 0 && !model_q[0].btb_pend && !model_q[0].bim_pend) begin
        void'(model_q.pop_front());
      end

      // Draw the free port cycles of the next cycle
      btb_free <= $urandom_range(99) < btb_free_pct;
      bim_free <= $urandom_range(99) < bim_free_pct;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  pc_t start_pool[24];
  upper_t upper_pool[20];

  function automatic pc_t random_target(pc_t start);
    pc_t target;
    target = pc_t'({$urandom, $urandom});
    if ($urandom_range(2) != 0) begin
      target[VaddrBits-1:OffsetBits+1] = start[VaddrBits-1:OffsetBits+1];
    end else begin
      target[VaddrBits-1:OffsetBits+1] = upper_pool[$urandom_range(19)];
    end
    return target;
  endfunction

  function automatic ol_update_t random_update(update_src_t src);
    ol_update_t upd;
    logic [287:0] noise;

    // Fill the fields the engine must ignore with noise
    noise = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    upd = noise[$bits(ol_update_t)-1:0];
    upd.src = src;
    upd.start = start_pool[$urandom_range(23)];
    upd.ctx = ctx_id_t'($urandom_range(3));
    upd.new_pos = parcel_t'($urandom_range(15));
    upd.new_kind = br_kind_t'($urandom_range(6));
    upd.new_rvc = 1'($urandom_range(1));
    upd.new_target = random_target(upd.start);
    if (src == UPD_DECODE) begin
      upd.new_valid = 1'b1;
    end else begin
      upd.new_valid  = $urandom_range(2) == 0;
      upd.cond_valid = 2'($urandom_range(3));
    end
    return upd;
  endfunction

  task automatic idle_inputs();
    commit_valid = 1'b0;
    decode_valid = 1'b0;
    discard = '0;
  endtask

  // Drive one cycle of inputs after the falling edge
  task automatic drive_cycle(int commit_pct, int decode_pct, int discard_pct, int disable_pct);
    @(negedge clk);
    commit_valid = $urandom_range(99) < commit_pct;
    commit_upd = random_update(UPD_COMMIT);
    decode_valid = $urandom_range(99) < decode_pct;
    decode_upd = random_update(UPD_DECODE);
    discard = '0;
    discard.btb = $urandom_range(999) < discard_pct;
    discard.tage = $urandom_range(999) < discard_pct;
    if ($urandom_range(999) < disable_pct) enable.btb = !enable.btb;
    if ($urandom_range(999) < disable_pct) enable.tage = !enable.tage;
  endtask

  task automatic drain(string phase);
    int cycles;
    @(negedge clk);
    idle_inputs();
    enable = '1;
    btb_free_pct = 100;
    bim_free_pct = 100;
    cycles = 0;
    while (!(empty && model_q.size() == 0) && cycles < 2000) begin
      @(negedge clk);
      cycles++;
    end
    check(empty && model_q.size() == 0, {phase, ": queue drains"});
  endtask

  task automatic send(ol_update_t upd, bit decode);
    @(negedge clk);
    commit_valid = !decode;
    commit_upd   = upd;
    decode_valid = decode;
    decode_upd   = upd;
    @(negedge clk);
    idle_inputs();
    drain("directed");
  endtask

  function automatic ol_update_t make_update(pc_t start, ctx_id_t ctx, int pos, br_kind_t kind,
                                             bit rvc, pc_t target);
    ol_update_t upd;
    upd = '0;
    upd.src = UPD_COMMIT;
    upd.start = start;
    upd.ctx = ctx;
    upd.new_valid = 1'b1;
    upd.new_pos = parcel_t'(pos);
    upd.new_kind = kind;
    upd.new_rvc = rvc;
    upd.new_target = target;
    upd.new_taken = 1'b1;
    return upd;
  endfunction

  // Find the way holding a block, -1 when none
  function automatic int find_way(pc_t start, ctx_id_t ctx);
    btb_set_t set;
    set = btb_set_of(start);
    for (int w = 0; w < BtbWays; w++) begin
      if (btb_vld[set][w] && btb_mem[set][w].tag == btb_tag_of(start) && btb_mem[set][w].ctx == ctx)
        return w;
    end
    return -1;
  endfunction

  function automatic btb_entry_t entry_of(pc_t start, ctx_id_t ctx);
    int way;
    way = find_way(start, ctx);
    if (way < 0) return '0;
    return btb_mem[btb_set_of(start)][way];
  endfunction

  // Check the length and slot positions of a stored entry against hand-worked values
  task automatic expect_entry(string name, pc_t start, ctx_id_t ctx, int len, int pos0, int pos1);
    btb_entry_t entry;
    entry = entry_of(start, ctx);
    check(find_way(start, ctx) >= 0, {name, ": entry present"});
    check(int'(entry.len) == len, $sformatf("%s: length %0d, expected %0d", name, entry.len, len));
    check(pos0 < 0 ? !entry.slot[0].valid : entry.slot[0].valid && int'(entry.slot[0].pos) == pos0,
          $sformatf(
          "%s: slot 0 %0b at %0d, expected %0d", name, entry.slot[0].valid, entry.slot[0].pos, pos0
          ));
    check(pos1 < 0 ? !entry.slot[1].valid : entry.slot[1].valid && int'(entry.slot[1].pos) == pos1,
          $sformatf(
          "%s: slot 1 %0b at %0d, expected %0d", name, entry.slot[1].valid, entry.slot[1].pos, pos1
          ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases

  task automatic phase_directed_btb();
    pc_t a;
    pc_t b;
    pc_t c;
    pc_t near_target;
    pc_t far_target;
    btb_entry_t entry;
    int first_region;
    $display("phase: directed BTB merges");
    a = pc_t'(38'h12_3456_7000);
    b = pc_t'(38'h12_3456_9010);
    c = pc_t'(38'h00_0777_0100);
    near_target = {a[VaddrBits-1:OffsetBits+1], 20'h0_4321};
    far_target = {18'h2_aaaa, 20'h0_1234};

    // Allocate, then add after, then add before to make three slots
    send(make_update(a, 1, 5, BR_COND, 1'b1, near_target), 1'b0);
    expect_entry("allocate", a, 1, 16, 5, -1);
    entry = entry_of(a, 1);
    check(entry.slot[0].offset == 20'h0_4321 && !entry.slot[0].far_target, "near offset");
    send(make_update(a, 1, 9, BR_JAL, 1'b0, near_target), 1'b1);
    expect_entry("add after", a, 1, 16, 5, 9);
    send(make_update(a, 1, 2, BR_COND, 1'b1, near_target), 1'b0);
    expect_entry("three slots", a, 1, 9, 2, 5);

    // Replace at the same position with a far target
    first_region = region_next;
    send(make_update(a, 1, 5, BR_IJMP, 1'b0, far_target), 1'b0);
    expect_entry("replace far", a, 1, 9, 2, 5);
    entry = entry_of(a, 1);
    check(
        entry.slot[1].kind == BR_IJMP && entry.slot[1].far_target &&
              int'(entry.slot[1].region) == first_region &&
              region_mem[first_region].upper == 18'h2_aaaa && region_mem[first_region].ctx == 1,
        "far slot takes a new region entry");

    // A second far target with the same upper bits reuses the region entry
    send(make_update(a, 1, 2, BR_JAL, 1'b1, {18'h2_aaaa, 20'h0_0042}), 1'b1);
    entry = entry_of(a, 1);
    check(int'(entry.slot[0].region) == first_region, "region entry reused");
    check(region_next == (first_region + 1) % RegionEntries, "no region entry allocated");

    // A new branch past two slots becomes the third and only sets the length
    send(make_update(a, 1, 12, BR_RET, 1'b1, near_target), 1'b0);
    expect_entry("third past", a, 1, 12, 2, 5);

    // A dropped far third slot still takes a region entry
    first_region = region_next;
    send(make_update(a, 1, 7, BR_JAL, 1'b0, {18'h1_5555, 20'h0_0010}), 1'b1);
    expect_entry("far third", a, 1, 7, 2, 5);
    check(
        region_mem[first_region].upper == 18'h1_5555 &&
              region_next == (first_region + 1) % RegionEntries,
        "dropped far slot region");

    // Straddling 32-bit branch at the last parcel
    send(make_update(b, 2, 14, BR_COND, 1'b1, near_target), 1'b0);
    send(make_update(b, 2, 15, BR_COND, 1'b1, near_target), 1'b0);
    expect_entry("rvc at 15", b, 2, 16, 14, 15);
    send(make_update(b, 2, 15, BR_JAL, 1'b0, near_target), 1'b1);
    expect_entry("straddle", b, 2, 15, 14, -1);

    // A branch at or past the length opens the block to 16
    send(make_update(b, 2, 15, BR_CALL, 1'b1, near_target), 1'b1);
    expect_entry("past length", b, 2, 16, 14, 15);

    // Returns keep no target
    send(make_update(c, 3, 3, BR_RET, 1'b1, far_target), 1'b1);
    entry = entry_of(c, 3);
    check(entry.slot[0].valid && entry.slot[0].offset == '0 && !entry.slot[0].far_target,
          "return slot has no target");

    // Same block in another context gets its own way
    send(make_update(c, 2, 7, BR_JAL, 1'b1, near_target), 1'b1);
    check(find_way(c, 2) >= 0 && find_way(c, 2) != find_way(c, 3), "context keeps its own way");
  endtask

  task automatic phase_lowest_way();
    pc_t d;
    btb_set_t set;
    btb_entry_t planted;
    $display("phase: lowest matching way");
    d = pc_t'(38'h01_2345_6780);
    set = btb_set_of(d);
    planted = '0;
    planted.tag = btb_tag_of(d);
    planted.ctx = 3;
    planted.len = 16;
    btb_mem[set][0] = planted;
    btb_vld[set][0] = 1'b0;
    btb_mem[set][1] = planted;
    btb_mem[set][1].ctx = 2;
    btb_vld[set][1] = 1'b1;
    btb_mem[set][2] = planted;
    btb_vld[set][2] = 1'b1;
    btb_mem[set][3] = planted;
    btb_vld[set][3] = 1'b1;
    send(make_update(d, 3, 4, BR_COND, 1'b1, d), 1'b0);
    check(btb_mem[set][2].slot[0].valid && !btb_mem[set][3].slot[0].valid,
          "lowest valid matching way written");
  endtask

  task automatic phase_directed_bim();
    ol_update_t upd;
    int row;
    int index;
    $display("phase: directed bimodal counters");
    upd = '0;
    upd.start = pc_t'(38'h00_0040_0104);
    upd.cond_valid = 2'b11;
    upd.cond_taken = 2'b01;
    index = int'({bim_block_of(upd.start), 1'b0});
    row = index / BimRowBits;
    bim_pred_mem[row] = '0;
    bim_hyst_mem[row] = '0;

    // Slot 0 taken raises the shared hysteresis, slot 1 not taken lowers it again
    send(upd, 1'b0);
    check(
        bim_pred_mem[row][index%32] == 1'b0 && bim_pred_mem[row][index%32+1] == 1'b0 &&
              bim_hyst_mem[row][(index%32)/4] == 1'b0,
        "shared hysteresis, taken then not taken");

    // Both taken: slot 0 to 1, slot 1 sees hysteresis 1 and reaches 2
    upd.cond_taken = 2'b11;
    send(upd, 1'b0);
    check(
        bim_pred_mem[row][index%32] == 1'b0 && bim_pred_mem[row][index%32+1] == 1'b1 &&
              bim_hyst_mem[row][(index%32)/4] == 1'b0,
        "shared hysteresis, both taken");

    // Saturate at 3
    repeat (3) send(upd, 1'b0);
    check(
        bim_pred_mem[row][index%32] == 1'b1 && bim_pred_mem[row][index%32+1] == 1'b1 &&
              bim_hyst_mem[row][(index%32)/4] == 1'b1,
        "counters saturate");
  endtask

  task automatic phase_drops();
    int accepted;
    $display("phase: drops at a full queue");
    @(negedge clk);
    btb_free_pct = 0;
    bim_free_pct = 0;
    accepted = 0;

    // Offer two updates a cycle with both ports blocked
    for (int i = 0; i < 12; i++) begin
      drive_cycle(100, 100, 0, 0);
      @(posedge clk);
      accepted += int'((commit_upd.new_valid || commit_upd.cond_valid != 0) && !commit_drop);
      accepted += int'(!decode_drop);
    end
    check(accepted == QueueDepth, $sformatf(
          "%0d accepted first_region drops, expected %0d", accepted, QueueDepth));
    check(!empty, "queue holds its entries while the ports are blocked");
    drain("drops");
  endtask

  task automatic phase_random(string name, int cycles, int commit_pct, int decode_pct, int free_pct,
                              int discard_pct, int disable_pct);
    $display("phase: %s, %0d cycles", name, cycles);
    btb_free_pct = free_pct;
    bim_free_pct = free_pct;
    for (int i = 0; i < cycles; i++) begin
      if (i % 500 == 0) begin
        btb_free_pct = $urandom_range(free_pct, 100);
        bim_free_pct = $urandom_range(free_pct, 100);
      end
      drive_cycle(commit_pct, decode_pct, discard_pct, disable_pct);
    end
    drain(name);
  endtask

  task automatic phase_reset();
    $display("phase: reset in mid-traffic");
    btb_free_pct = 40;
    bim_free_pct = 40;
    repeat (200) drive_cycle(60, 30, 0, 0);
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(empty, "queue empty in reset");

    // Offer updates in the first cycle after reset
    rst_n = 1'b1;
    commit_valid = 1'b1;
    commit_upd = random_update(UPD_COMMIT);
    commit_upd.new_valid = 1'b1;
    decode_valid = 1'b1;
    decode_upd = random_update(UPD_DECODE);
    @(posedge clk);
    check(!commit_drop && !decode_drop, "updates accepted in the first cycle after reset");
    drain("reset");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    btb_writes_seen = 0;
    bim_writes_seen = 0;
    drops_seen = 0;
    region_next = 0;
    for (int s = 0; s < BtbSets; s++) begin
      btb_vld[s] = '0;
      btb_victim[s] = 0;
      for (int w = 0; w < BtbWays; w++) btb_mem[s][w] = '0;
    end
    for (int i = 0; i < RegionEntries; i++) region_mem[i] = '{upper: 18'h3_ffff, ctx: 4'hf};
    for (int r = 0; r < SramRows; r++) begin
      bim_pred_mem[r] = '0;
      bim_hyst_mem[r] = '1;
    end

    // Build address pools with shared sets and shared tags
    for (int i = 0; i < 24; i++) begin
      start_pool[i] = pc_t'({$urandom, $urandom});
      if (i >= 8 && i < 16) start_pool[i][18:1] = start_pool[i-8][18:1];
      if (i >= 16) start_pool[i][24:5] = start_pool[i-16][24:5];
    end
    for (int i = 0; i < 20; i++) upper_pool[i] = upper_t'($urandom);

    enable = '1;
    btb_free_pct = 100;
    bim_free_pct = 100;
    btb_free = 1'b1;
    bim_free = 1'b1;
    idle_inputs();
    commit_upd = '0;
    decode_upd = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_directed_btb();
    phase_lowest_way();
    phase_directed_bim();
    phase_drops();
    phase_random("random traffic, free ports", RandomCycles / 4, 50, 25, 90, 0, 0);
    phase_random("random traffic, busy ports", RandomCycles / 4, 50, 25, 20, 0, 0);
    phase_random("random traffic, discards and disables", RandomCycles / 4, 60, 30, 40, 5, 3);
    phase_reset();
    phase_random("random traffic after reset", RandomCycles / 4, 70, 40, 30, 2, 1);

    $display("writes checked: %0d BTB, %0d bimodal, %0d drops", btb_writes_seen, bim_writes_seen,
             drops_seen);
    check(btb_writes_seen > 1000 && bim_writes_seen > 1000 && drops_seen > 100,
          "random phases reached writes and drops");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "update unit test failed");
    $finish;
  end

endmodule
