// Update engine unit testbench

module tb_update;
  import ol_pkg::*;

  localparam int unsigned QueueDepth = OL_CFG.update_queue;
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned PoolRows = 6;
  localparam int unsigned PoolTags = 4;
  localparam int unsigned StarveLimit = 40;
  localparam int unsigned TageRowsTb = OL_CFG.tage_rows;

  // Arrays in the order the checker keeps them
  localparam int unsigned ArrayBtb = 0;
  localparam int unsigned ArrayBim = 1;
  localparam int unsigned ArraySc = 2;
  localparam int unsigned ArrayTage = 3;
  localparam int unsigned ArrayItt = ArrayTage + TageTables;
  localparam int unsigned Arrays = ArrayItt + IttageTables;

  typedef logic [Arrays-1:0] array_mask_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Design ports
  ol_enable_t enable;
  ol_struct_mask_t discard;
  ol_sweep_t sweep;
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
  ol_tage_upd_req_t [TageTables-1:0] tage_req;
  ol_tage_upd_rsp_t [TageTables-1:0] tage_rsp;
  ol_sc_upd_req_t sc_req;
  ol_sc_upd_rsp_t sc_rsp;
  ol_itt_upd_req_t [IttageTables-1:0] itt_req;
  ol_itt_upd_rsp_t [IttageTables-1:0] itt_rsp;
  logic hold;
  logic bim_silent;
  logic [TageTables-1:0] tage_silent;
  logic sc_silent;
  logic [IttageTables-1:0] itt_silent;
  logic empty;
  logic [CtxIds-1:0] ctx_in_use;

  ol_update dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .discard_i     (discard),
      .sweep_i       (sweep),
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
      .tage_req_o    (tage_req),
      .tage_rsp_i    (tage_rsp),
      .sc_req_o      (sc_req),
      .sc_rsp_i      (sc_rsp),
      .itt_req_o     (itt_req),
      .itt_rsp_i     (itt_rsp),
      .hold_o        (hold),
      .bim_silent_o  (bim_silent),
      .tage_silent_o (tage_silent),
      .sc_silent_o   (sc_silent),
      .itt_silent_o  (itt_silent),
      .empty_o       (empty),
      .ctx_in_use_o  (ctx_in_use)
  );

  // ---------------------------------------------------------------------------------------------
  // Array contents

  btb_entry_t btb_mem[BtbSets][BtbWays];
  logic [BtbWays-1:0] btb_vld[BtbSets];
  int btb_victim[BtbSets];
  region_entry_t region_mem[RegionEntries];
  int region_next;
  logic [BimRowBits-1:0] bim_pred_mem[SramRows];
  logic [BimHystRowBits-1:0] bim_hyst_mem[SramRows];
  tage_line_t tage_mem[TageTables][TageRowsTb];
  sc_line_t sc_mem[SramRows];
  itt_entry_t itt_mem[IttageTables][SramRows];

  // Prediction reads of this cycle, drawn before the rising edge
  logic [Arrays-1:0] pred_on;
  int pred_row[Arrays];
  int pred_pct;
  int pred_pool_pct;
  logic hold_s2_q;

  // Rows that updates and prediction reads share
  int tage_row_pool[TageTables][PoolRows];
  tage_tag_t tage_tag_pool[TageTables][PoolTags];
  int sc_row_pool[PoolRows];
  int itt_row_pool[IttageTables][PoolRows];
  itt_tag_t itt_tag_pool[IttageTables][PoolTags];
  pc_t start_pool[24];
  upper_t upper_pool[20];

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

  // Decide grants by the port rules
  bit ports_blocked;

  function automatic bit grant(int array, bit write, int row, int half_bit);
    if (ports_blocked) return 1'b0;
    if (!pred_on[array]) return 1'b1;
    if (write && pred_row[array] == row) return 1'b1;
    if (half_bit >= 0 && ((pred_row[array] >> half_bit) & 1) != ((row >> half_bit) & 1)) begin
      return write || array == ArrayBtb;
    end
    return 1'b0;
  endfunction

  function automatic bit sweeping(int array);
    if (!sweep.valid) return 1'b0;
    if (array == ArrayBtb) return sweep.mask.btb;
    if (array == ArraySc) return sweep.mask.sc;
    if (array >= ArrayItt) return sweep.mask.ittage;
    return sweep.mask.tage;
  endfunction

  // Returned reads, one cycle after every read
  logic [Arrays-1:0] ret_valid_q;
  int ret_row_q[Arrays];
  btb_entry_t [BtbWays-1:0] btb_ret_q;
  logic [BtbWays-1:0] btb_ret_vld_q;
  logic [BimRowBits-1:0] bim_ret_pred_q;
  logic [BimHystRowBits-1:0] bim_ret_hyst_q;
  tage_line_t [TageTables-1:0] tage_ret_q;
  sc_line_t sc_ret_q;
  itt_entry_t [IttageTables-1:0] itt_ret_q;

  always_comb begin
    btb_rsp = '0;
    btb_rsp.gnt = !sweeping(ArrayBtb) && grant(ArrayBtb, btb_req.write, int'(btb_req.set), 8);
    btb_rsp.rdata_valid = ret_valid_q[ArrayBtb];
    btb_rsp.rdata_set = btb_set_t'(ret_row_q[ArrayBtb]);
    btb_rsp.rdata = btb_ret_q;
    btb_rsp.rvalid = btb_ret_vld_q;
    bim_rsp = '0;
    bim_rsp.gnt = !sweeping(ArrayBim) && grant(ArrayBim, bim_req.write, int'(bim_req.row), -1);
    bim_rsp.rdata_valid = ret_valid_q[ArrayBim];
    bim_rsp.rdata_row = sram_row_t'(ret_row_q[ArrayBim]);
    bim_rsp.pred = bim_ret_pred_q;
    bim_rsp.hyst = bim_ret_hyst_q;
    for (int t = 0; t < TageTables; t++) begin
      tage_rsp[t] = '0;
      tage_rsp[t].gnt = !sweeping(ArrayTage + t) &&
          grant(ArrayTage + t, tage_req[t].write, int'(tage_req[t].row), 8);
      tage_rsp[t].rdata_valid = ret_valid_q[ArrayTage+t];
      tage_rsp[t].rdata_row = tage_row_t'(ret_row_q[ArrayTage+t]);
      tage_rsp[t].rdata = tage_ret_q[t];
    end
    sc_rsp = '0;
    sc_rsp.gnt = !sweeping(ArraySc) && grant(ArraySc, sc_req.write, int'(sc_req.row), -1);
    sc_rsp.rdata_valid = ret_valid_q[ArraySc];
    sc_rsp.rdata_row = sram_row_t'(ret_row_q[ArraySc]);
    sc_rsp.rdata = sc_ret_q;
    for (int j = 0; j < IttageTables; j++) begin
      itt_rsp[j] = '0;
      itt_rsp[j].gnt = !sweeping(ArrayItt + j) &&
          grant(ArrayItt + j, itt_req[j].write, int'(itt_req[j].row), -1);
      itt_rsp[j].rdata_valid = ret_valid_q[ArrayItt+j];
      itt_rsp[j].rdata_row = itt_row_t'(ret_row_q[ArrayItt+j]);
      itt_rsp[j].rdata = itt_ret_q[j];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Expected rows, written from the training rules

  int passed;
  int failed;
  int writes_seen[Arrays];
  int silent_seen[Arrays];
  int aging_seen;
  bit flush_watch;
  int tage_writes_after_flush;
  int aging_after_flush;
  int drops_seen;
  int holds_seen;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  function automatic upper_t upper_part(pc_t pc);
    return pc[VaddrBits-1:OffsetBits+1];
  endfunction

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
      n.offset = upd.new_target[OffsetBits:1];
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

  // Bimodal row after one update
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

  // Tagged-table row of table t after one update, and whether the update names the table
  function automatic tage_line_t model_tage(ol_update_t upd, int t, tage_line_t line,
                                            output bit named);
    tage_line_t result;
    tage_pick_t pick;
    int provider;
    int alloc;
    bit outcome;
    bit tag_ok;
    result = line;
    named  = 1'b0;
    if (!upd.meta.tage_read) return result;
    for (int s = 0; s < 2; s++) begin
      if (!upd.cond_valid[s]) continue;
      pick = tage_pick(upd.meta.tage, s, upd.meta.bim_pred[s], upd.meta.bim_hyst[s]);
      provider = int'(pick.provider);
      outcome = upd.cond_taken[s];
      tag_ok = line[s].tag == upd.meta.tage.tag[t];

      // Provider
      if (provider == t + 1) begin
        named = 1'b1;
        if (tag_ok) begin
          if (outcome && result[s].ctr != 7) result[s].ctr++;
          if (!outcome && result[s].ctr != 0) result[s].ctr--;
          if (pick.prov_dir != pick.alt_dir) begin
            if (pick.prov_dir == outcome && result[s].u != 3) result[s].u++;
            if (pick.prov_dir != outcome && result[s].u != 0) result[s].u--;
          end
        end
      end

      // Alternate that was used
      if (pick.use_alt && int'(pick.alt) == t + 1) begin
        named = 1'b1;
        if (tag_ok) begin
          if (outcome && result[s].ctr != 7) result[s].ctr++;
          if (!outcome && result[s].ctr != 0) result[s].ctr--;
        end
      end

      // Allocation or aging of the candidates
      if (pick.dir != outcome && provider != TageTables) begin
        alloc = -1;
        for (int c = TageTables - 1; c >= provider; c--) begin
          if (upd.meta.tage.u[s][c] == 0) alloc = c;
        end
        if (alloc == t) begin
          named = 1'b1;
          result[s].tag = upd.meta.tage.tag[t];
          result[s].ctr = outcome ? 3'd4 : 3'd3;
          result[s].u = 2'd0;
        end else if (alloc < 0 && t >= provider) begin
          named = 1'b1;
          if (result[s].u != 0) result[s].u--;
        end
      end
    end
    return result;
  endfunction

  // Corrector row after one update
  function automatic sc_line_t model_sc(ol_update_t upd, sc_line_t line, output bit named);
    sc_line_t result;
    int field;
    int at;
    result = line;
    named  = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (!(upd.cond_valid[s] && upd.meta.sc.used[s])) continue;
      named = 1'b1;
      at = 2 * s + int'(upd.meta.tage_dir[s]);
      field = int'($signed(line[at]));
      if (upd.cond_taken[s]) field = field == 31 ? 31 : field + 1;
      else field = field == -32 ? -32 : field - 1;
      result[at] = 8'(field);
    end
    return result;
  endfunction

  // Indirect-table entry of table j after one update
  function automatic itt_entry_t model_itt(ol_update_t upd, int j, itt_entry_t entry,
                                           output bit named);
    itt_entry_t result;
    int provider;
    int alloc;
    result = entry;
    named  = 1'b0;
    if (!(upd.ind_valid && upd.meta.itt.read)) return result;
    provider = -1;
    for (int k = 0; k < IttageTables; k++) if (upd.meta.itt.hit[k]) provider = k;

    // Provider
    if (provider == j) begin
      named = 1'b1;
      if (entry.valid && entry.tag == upd.meta.itt.tag[j] && entry.ctx == upd.ctx) begin
        if (entry.target == upd.ind_target[IttTargetBits:1]) begin
          if (entry.conf != 3) result.conf++;
          result.u = 1'b1;
        end else if (entry.conf == 0) begin
          result.target = upd.ind_target[IttTargetBits:1];
        end else begin
          result.conf--;
        end
      end
    end

    // Allocation above the provider, or clear the useful bits there
    if (upd.meta.itt.target != upd.ind_target &&
        upd.ind_target[VaddrBits-1:IttTargetBits+1] == upd.start[VaddrBits-1:IttTargetBits+1] &&
        provider != IttageTables - 1) begin
      alloc = -1;
      for (int k = IttageTables - 1; k > provider; k--) if (!upd.meta.itt.u[k]) alloc = k;
      if (alloc == j) begin
        named = 1'b1;
        result = '{1'b1, upd.meta.itt.tag[j], upd.ctx, upd.ind_target[IttTargetBits:1], 2'd0, 1'b0};
      end else if (alloc < 0 && j > provider) begin
        named = 1'b1;
        result.u = 1'b0;
      end
    end
    return result;
  endfunction

  // Slots of an update that find no table to allocate in
  function automatic int aging_steps(ol_update_t upd);
    tage_pick_t pick;
    int steps;
    bit found;
    steps = 0;
    if (!upd.meta.tage_read) return 0;
    for (int s = 0; s < 2; s++) begin
      if (!upd.cond_valid[s]) continue;
      pick = tage_pick(upd.meta.tage, s, upd.meta.bim_pred[s], upd.meta.bim_hyst[s]);
      if (pick.dir == upd.cond_taken[s] || int'(pick.provider) == TageTables) continue;
      found = 1'b0;
      for (int c = int'(pick.provider); c < TageTables; c++) begin
        if (upd.meta.tage.u[s][c] == 0) found = 1'b1;
      end
      steps += int'(!found);
    end
    return steps;
  endfunction

  // Arrays an update needs
  function automatic array_mask_t model_needs(ol_update_t upd, bit decode);
    array_mask_t needs;
    bit named;
    needs = '0;
    needs[ArrayBtb] = decode || upd.new_valid;
    if (decode) return needs;
    needs[ArrayBim] = upd.cond_valid != 0;
    for (int t = 0; t < TageTables; t++) begin
      void'(model_tage(upd, t, '0, named));
      needs[ArrayTage+t] = named;
    end
    void'(model_sc(upd, '0, named));
    needs[ArraySc] = named;
    for (int j = 0; j < IttageTables; j++) begin
      void'(model_itt(upd, j, '0, named));
      needs[ArrayItt+j] = named;
    end
    return needs;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Queue model and per-cycle checks

  typedef struct {
    ol_update_t  upd;
    array_mask_t pend;
  } model_entry_t;

  model_entry_t model_q[$];
  int wait_cycles[Arrays];
  int last_aging_row[TageTables];
  int last_aging_wrap[TageTables];
  int aging_count;
  int aging_wraps;

  function automatic int oldest_pending(int array);
    foreach (model_q[i]) if (model_q[i].pend[array]) return i;
    return -1;
  endfunction

  function automatic array_mask_t killed();
    array_mask_t mask;
    mask = '0;
    mask[ArrayBtb] = discard.btb || !enable.btb;
    mask[ArrayBim] = discard.tage || !enable.tage;
    mask[ArraySc] = discard.sc || !enable.sc;
    for (int t = 0; t < TageTables; t++) mask[ArrayTage+t] = discard.tage || !enable.tage;
    for (int j = 0; j < IttageTables; j++) mask[ArrayItt+j] = discard.ittage || !enable.ittage;
    return mask;
  endfunction

  // Check one completion of a direction or indirect array, a write or a silent one
  function automatic void complete(int array, bit write, bit is_silent, string what,
                                   logic [63:0] current, logic [63:0] written,
                                   logic [63:0] expected, bit row_ok);
    int idx;
    idx = oldest_pending(array);
    check(idx >= 0, {what, ": completion with no update waiting"});
    if (idx < 0) return;
    if (write) begin
      check(row_ok, {what, ": write to another row than the oldest update's"});
      check(written == expected, $sformatf(
            "%s: wrote %h over %h, expected %h", what, written, current, expected));
      check(written != current, {what, ": silent write issued"});
      writes_seen[array]++;
    end
    if (is_silent) begin
      check(expected == current, $sformatf(
            "%s: reported silent, but %h would become %h", what, current, expected));
      silent_seen[array]++;
    end
    model_q[idx].pend[array] = 1'b0;
    wait_cycles[array] = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      ret_valid_q <= '0;
      hold_s2_q   <= 1'b0;
      for (int t = 0; t < TageTables; t++) begin
        last_aging_row[t]  = -1;
        last_aging_wrap[t] = 0;
      end
      aging_count = 0;
      aging_wraps = 0;
      for (int a = 0; a < Arrays; a++) wait_cycles[a] = 0;
    end else begin
      automatic logic [CtxIds-1:0] exp_in_use = '0;
      automatic bit commit_want;
      automatic bit commit_ok;
      automatic bit decode_ok;
      automatic array_mask_t kill = killed();
      automatic int idx;
      automatic bit named;
      automatic logic [Arrays-1:0] read_gnt;

      // Check status against the entries held at the start of the cycle
      foreach (model_q[i]) exp_in_use[model_q[i].upd.ctx] = 1'b1;
      check(empty == (model_q.size() == 0), $sformatf(
            "empty %0b with %0d queued", empty, model_q.size()));
      check(ctx_in_use == exp_in_use, $sformatf("ctx in use %h, expected %h", ctx_in_use, exp_in_use
            ));
      holds_seen += int'(hold);

      // Check which arrivals fit
      commit_want = commit_valid && (commit_upd.new_valid || commit_upd.cond_valid != 0 ||
                                     (commit_upd.ind_valid && commit_upd.meta.itt.read));
      commit_ok = commit_want && model_q.size() < QueueDepth;
      decode_ok = decode_valid && model_q.size() + int'(commit_ok) < QueueDepth;
      check(commit_drop == (commit_want && !commit_ok), "commit drop");
      check(decode_drop == (decode_valid && !decode_ok), "decode drop");
      drops_seen += int'(commit_drop) + int'(decode_drop);

      // Check and apply a BTB write
      if (btb_req.valid && btb_rsp.gnt && btb_req.write) begin
        automatic btb_expect_t exp;
        automatic btb_set_t set;
        automatic int way;
        check(!kill[ArrayBtb], "BTB write while BTB work is discarded");
        idx = oldest_pending(ArrayBtb);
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
          model_q[idx].pend[ArrayBtb] = 1'b0;
          wait_cycles[ArrayBtb] = 0;
          writes_seen[ArrayBtb]++;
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

      // Check and apply a bimodal write or silent completion
      if ((bim_req.valid && bim_rsp.gnt && bim_req.write) || bim_silent) begin
        automatic int row;
        automatic logic [BimRowBits-1:0] pred;
        automatic logic [BimHystRowBits-1:0] hyst;
        automatic bit write = bim_req.valid && bim_rsp.gnt && bim_req.write;
        check(!(write && bim_silent), "bimodal write in a silent completion");
        check(!kill[ArrayBim], "bimodal completion while its work is discarded");
        idx = oldest_pending(ArrayBim);
        if (idx >= 0) model_bim(model_q[idx].upd, row, pred, hyst);
        else row = int'(bim_req.row);
        complete(ArrayBim, write, bim_silent, "bimodal", 64'({bim_pred_mem[row], bim_hyst_mem[row]
                 }), 64'({bim_req.pred, bim_req.hyst}), 64'({pred, hyst}),
                 int'(bim_req.row) == row);
        if (write) begin
          bim_pred_mem[bim_req.row] = bim_req.pred;
          bim_hyst_mem[bim_req.row] = bim_req.hyst;
        end
      end

      // Check and apply tagged-table writes, aging writes and silent completions
      for (int t = 0; t < TageTables; t++) begin
        automatic bit write = tage_req[t].valid && tage_rsp[t].gnt && tage_req[t].write;
        automatic int row;
        automatic tage_line_t expected;
        if (write && flush_watch) begin
          tage_writes_after_flush++;
          aging_after_flush += int'(tage_req[t].aging);
        end
        if (write && tage_req[t].aging) begin
          row = int'(tage_req[t].row);
          expected = tage_mem[t][row];
          for (int s = 0; s < 2; s++) expected[s].u = expected[s].u >> 1;
          check(oldest_pending(ArrayTage + t) < 0, $sformatf(
                "table %0d: aging write while an update needs the table", t));
          check(!kill[ArrayTage+t], "aging write while the tables are off");
          check(tage_req[t].wdata == expected && expected != tage_mem[t][row], $sformatf(
                "table %0d: aging write %h over %h", t, tage_req[t].wdata, tage_mem[t][row]));
          check(row > last_aging_row[t] || aging_wraps > last_aging_wrap[t], $sformatf(
                "table %0d: aging row %0d after row %0d", t, row, last_aging_row[t]));
          last_aging_row[t]  = row == TageRowsTb - 1 ? -1 : row;
          last_aging_wrap[t] = aging_wraps;
          tage_mem[t][row]   = tage_req[t].wdata;
          aging_seen++;
        end else if (write || tage_silent[t]) begin
          check(!(write && tage_silent[t]), "tagged-table write in a silent completion");
          check(!kill[ArrayTage+t], "tagged-table completion while its work is discarded");
          idx = oldest_pending(ArrayTage + t);
          row = idx >= 0 ? int'(model_q[idx].upd.meta.tage.row[t]) : int'(tage_req[t].row);
          expected = idx >= 0 ? model_tage(model_q[idx].upd, t, tage_mem[t][row], named) : '0;
          complete(ArrayTage + t, write, tage_silent[t], $sformatf("table %0d", t),
                   64'(tage_mem[t][row]), 64'(tage_req[t].wdata), 64'(expected),
                   int'(tage_req[t].row) == row);
          if (write) tage_mem[t][tage_req[t].row] = tage_req[t].wdata;
        end
      end

      // Check and apply a corrector write or silent completion
      if ((sc_req.valid && sc_rsp.gnt && sc_req.write) || sc_silent) begin
        automatic bit write = sc_req.valid && sc_rsp.gnt && sc_req.write;
        automatic int row;
        automatic sc_line_t expected;
        check(!(write && sc_silent), "corrector write in a silent completion");
        check(!kill[ArraySc], "corrector completion while its work is discarded");
        idx = oldest_pending(ArraySc);
        row = idx >= 0 ? int'(model_q[idx].upd.meta.sc.row) : int'(sc_req.row);
        expected = idx >= 0 ? model_sc(model_q[idx].upd, sc_mem[row], named) : '0;
        complete(ArraySc, write, sc_silent, "corrector", 64'(sc_mem[row]), 64'(sc_req.wdata),
                 64'(expected), int'(sc_req.row) == row);
        if (write) sc_mem[sc_req.row] = sc_req.wdata;
      end

      // Check and apply indirect-table writes and silent completions
      for (int j = 0; j < IttageTables; j++) begin
        automatic bit write = itt_req[j].valid && itt_rsp[j].gnt && itt_req[j].write;
        automatic int row;
        automatic itt_entry_t expected;
        if (write || itt_silent[j]) begin
          check(!(write && itt_silent[j]), "indirect-table write in a silent completion");
          check(!kill[ArrayItt+j], "indirect-table completion while its work is discarded");
          idx = oldest_pending(ArrayItt + j);
          row = idx >= 0 ? int'(model_q[idx].upd.meta.itt.row[j]) : int'(itt_req[j].row);
          expected = idx >= 0 ? model_itt(model_q[idx].upd, j, itt_mem[j][row], named) : '0;
          complete(ArrayItt + j, write, itt_silent[j], $sformatf("indirect table %0d", j),
                   64'(itt_mem[j][row]), 64'(itt_req[j].wdata), 64'(expected),
                   int'(itt_req[j].row) == row);
          if (write) itt_mem[j][itt_req[j].row] = itt_req[j].wdata;
        end
      end

      // Return every read one cycle later, with the data after this cycle's write
      read_gnt[ArrayBtb] = btb_req.valid && btb_rsp.gnt && !btb_req.write;
      read_gnt[ArrayBim] = bim_req.valid && bim_rsp.gnt && !bim_req.write;
      read_gnt[ArraySc]  = sc_req.valid && sc_rsp.gnt && !sc_req.write;
      for (int t = 0; t < TageTables; t++) begin
        read_gnt[ArrayTage+t] = tage_req[t].valid && tage_rsp[t].gnt && !tage_req[t].write;
      end
      for (int j = 0; j < IttageTables; j++) begin
        read_gnt[ArrayItt+j] = itt_req[j].valid && itt_rsp[j].gnt && !itt_req[j].write;
      end
      for (int a = 0; a < Arrays; a++) begin
        automatic int row;
        check(!(read_gnt[a] && pred_on[a] && a != ArrayBtb), $sformatf(
              "array %0d: training read granted beside a prediction read", a));
        row = pred_row[a];
        if (a == ArrayBtb && read_gnt[a]) row = int'(btb_req.set);
        if (a == ArrayBim && read_gnt[a]) row = int'(bim_req.row);
        if (a == ArraySc && read_gnt[a]) row = int'(sc_req.row);
        if (a >= ArrayTage && a < ArrayItt && read_gnt[a]) row = int'(tage_req[a-ArrayTage].row);
        if (a >= ArrayItt && read_gnt[a]) row = int'(itt_req[a-ArrayItt].row);
        ret_valid_q[a] <= read_gnt[a] || (pred_on[a] && !ports_blocked);
        ret_row_q[a]   <= row;
        if (a == ArrayBtb) begin
          for (int w = 0; w < BtbWays; w++) btb_ret_q[w] <= btb_mem[row][w];
          btb_ret_vld_q <= btb_vld[row];
        end else if (a == ArrayBim) begin
          bim_ret_pred_q <= bim_pred_mem[row];
          bim_ret_hyst_q <= bim_hyst_mem[row];
        end else if (a == ArraySc) begin
          sc_ret_q <= sc_mem[row];
        end else if (a < ArrayItt) begin
          tage_ret_q[a-ArrayTage] <= tage_mem[a-ArrayTage][row];
        end else begin
          itt_ret_q[a-ArrayItt] <= itt_mem[a-ArrayItt][row];
        end
      end

      // Apply a sweep row: clear the direction arrays, and in the indirect tables clear the
      // entries of a context that no queued update carries
      if (sweep.valid) begin
        if (sweep.mask.tage) begin
          bim_pred_mem[sweep.row] = '0;
          bim_hyst_mem[sweep.row] = '1;
          for (int t = 0; t < TageTables; t++) begin
            for (int s = 0; s < 2; s++) begin
              tage_mem[t][{1'b0, sweep.row}][s] = '{tag: '0, ctr: 3'd3, u: '0};
              tage_mem[t][{1'b1, sweep.row}][s] = '{tag: '0, ctr: 3'd3, u: '0};
            end
            last_aging_row[t] = -1;
          end
          aging_count = 0;
        end
        if (sweep.mask.sc) sc_mem[sweep.row] = '0;
        if (sweep.mask.ittage) begin
          for (int j = 0; j < IttageTables; j++) begin
            if (itt_mem[j][sweep.row].ctx == sweep.ctx) itt_mem[j][sweep.row].valid = 1'b0;
          end
        end
      end

      // Count the waits of each array's oldest update
      for (int a = 0; a < Arrays; a++) begin
        if (oldest_pending(a) >= 0) begin
          wait_cycles[a]++;
          check(wait_cycles[a] < StarveLimit + (sweep.valid ? 1000 : 0), $sformatf(
                "array %0d: oldest update waited %0d cycles", a, wait_cycles[a]));
        end else begin
          wait_cycles[a] = 0;
        end
      end

      // Discard the work of switched-off or flushed arrays
      foreach (model_q[i]) model_q[i].pend &= ~kill;

      // Count the aging steps of an accepted update
      if (commit_ok && !kill[ArrayTage]) begin
        aging_count += aging_steps(commit_upd);
        if (aging_count >= 1024) begin
          aging_count -= 1024;
          aging_wraps++;
        end
      end

      // Queue arrivals, commit first
      if (commit_ok) begin
        model_q.push_back('{upd: commit_upd, pend: model_needs(commit_upd, 1'b0) & ~kill});
      end
      if (decode_ok) begin
        model_q.push_back('{upd: decode_upd, pend: model_needs(decode_upd, 1'b1) & ~kill});
      end

      // Retire finished entries from the head
      while (model_q.size() > 0 && model_q[0].pend == '0) void'(model_q.pop_front());

      hold_s2_q <= hold;
    end
  end

  // Draw the prediction reads of the next cycle. A hold stops S1 reads in its cycle and S2
  // reads (corrector, indirect tables) one cycle later.
  bit loop_mode;
  ol_update_t loop_upd;

  always @(negedge clk) begin
    for (int a = 0; a < Arrays; a++) begin
      automatic bit s2_read = a == ArraySc || a >= ArrayItt;
      pred_on[a]  = $urandom_range(99) < pred_pct && !sweeping(a) && !(s2_read ? hold_s2_q : hold);
      pred_row[a] = random_row(a, $urandom_range(99) < pred_pool_pct);
    end

    // Read the loop's own rows in a tight loop
    if (loop_mode) begin
      pred_row[ArrayBtb] = int'(btb_set_of(loop_upd.start));
      pred_row[ArrayBim] = int'({bim_block_of(loop_upd.start), 1'b0}) / BimRowBits;
      pred_row[ArraySc]  = int'(loop_upd.meta.sc.row);
      for (int t = 0; t < TageTables; t++) pred_row[ArrayTage+t] = int'(loop_upd.meta.tage.row[t]);
      for (int j = 0; j < IttageTables; j++) pred_row[ArrayItt+j] = int'(loop_upd.meta.itt.row[j]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus

  function automatic int random_row(int array, bit from_pool);
    int pick;
    pick = $urandom_range(PoolRows - 1);
    if (array == ArrayBtb) begin
      return from_pool ? int'(btb_set_of(start_pool[$urandom_range(23)])) : $urandom_range(511);
    end else if (array == ArrayBim) begin
      return from_pool ? int'({bim_block_of(start_pool[$urandom_range(23)]), 1'b0}) / BimRowBits :
          $urandom_range(255);
    end else if (array == ArraySc) begin
      return from_pool ? sc_row_pool[pick] : $urandom_range(255);
    end else if (array < ArrayItt) begin
      return from_pool ? tage_row_pool[array-ArrayTage][pick] : $urandom_range(511);
    end
    return from_pool ? itt_row_pool[array-ArrayItt][pick] : $urandom_range(255);
  endfunction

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
    logic [639:0] noise;
    tage_pick_t pick;

    // Fill the fields the engine must ignore with noise
    for (int w = 0; w < 20; w++) noise[w*32+:32] = $urandom;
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
      return upd;
    end
    upd.new_valid = $urandom_range(3) == 0;
    upd.cond_valid = 2'($urandom_range(3));

    // Tagged-table metadata on shared rows and tags
    upd.meta.tage_read = $urandom_range(7) != 0;
    for (int t = 0; t < TageTables; t++) begin
      upd.meta.tage.row[t] = tage_row_t'(tage_row_pool[t][$urandom_range(PoolRows-1)]);
      upd.meta.tage.tag[t] = tage_tag_pool[t][$urandom_range(PoolTags-1)];
      for (int s = 0; s < 2; s++) begin
        upd.meta.tage.hit[s][t] = $urandom_range(3) == 0;
        upd.meta.tage.u[s][t]   = $urandom_range(2) == 0 ? 2'd0 : 2'($urandom_range(3));
      end
    end
    for (int s = 0; s < 2; s++) begin
      pick = tage_pick(upd.meta.tage, s, upd.meta.bim_pred[s], upd.meta.bim_hyst[s]);
      upd.meta.tage_dir[s] = pick.dir;
    end

    // Corrector and indirect-table metadata
    upd.meta.sc.row = sram_row_t'(sc_row_pool[$urandom_range(PoolRows-1)]);
    upd.ind_valid = $urandom_range(2) == 0;
    upd.meta.itt.read = $urandom_range(4) != 0;
    for (int j = 0; j < IttageTables; j++) begin
      upd.meta.itt.row[j] = itt_row_t'(itt_row_pool[j][$urandom_range(PoolRows-1)]);
      upd.meta.itt.tag[j] = itt_tag_pool[j][$urandom_range(PoolTags-1)];
      upd.meta.itt.hit[j] = $urandom_range(2) == 0;
      upd.meta.itt.u[j]   = 1'($urandom_range(1));
    end
    upd.ind_target = random_target(upd.start);
    upd.ind_target[IttTargetBits:1] = {2'($urandom_range(3)), 23'h12_3456};
    upd.meta.itt.target = $urandom_range(2) == 0 ? upd.ind_target : random_target(upd.start);
    return upd;
  endfunction

  // Build a commit update whose two slots find no tagged table to allocate in
  function automatic ol_update_t no_allocation_update();
    ol_update_t upd;
    upd = random_update(UPD_COMMIT);
    upd.cond_valid = 2'b11;
    upd.meta.tage_read = 1'b1;
    upd.meta.tage.hit = '0;
    upd.meta.bim_pred = ~upd.cond_taken;
    for (int t = 0; t < TageTables; t++) begin
      upd.meta.tage.u[0][t] = 2'd1 + 2'($urandom_range(2));
      upd.meta.tage.u[1][t] = 2'd1 + 2'($urandom_range(2));
    end
    return upd;
  endfunction

  task automatic idle_inputs();
    commit_valid = 1'b0;
    decode_valid = 1'b0;
    discard = '0;
    sweep = '0;
  endtask

  // Drive one cycle of inputs after the falling edge
  task automatic drive_cycle(int commit_pct, int decode_pct, int discard_pct, int disable_pct,
                             int sweep_pct);
    @(negedge clk);
    commit_valid = $urandom_range(99) < commit_pct;
    commit_upd = random_update(UPD_COMMIT);
    decode_valid = $urandom_range(99) < decode_pct;
    decode_upd = random_update(UPD_DECODE);
    discard = '0;
    discard.btb = $urandom_range(999) < discard_pct;
    discard.tage = $urandom_range(999) < discard_pct;
    discard.sc = $urandom_range(999) < discard_pct;
    discard.ittage = $urandom_range(999) < discard_pct;
    if ($urandom_range(999) < disable_pct) enable.btb = !enable.btb;
    if ($urandom_range(999) < disable_pct) enable.tage = !enable.tage;
    if ($urandom_range(999) < disable_pct) enable.sc = !enable.sc;
    if ($urandom_range(999) < disable_pct) enable.ittage = !enable.ittage;

    // Sweep a row of context entries now and then, as a context reclaim does
    sweep = '0;
    if ($urandom_range(999) < sweep_pct) begin
      sweep.valid = 1'b1;
      sweep.ctx_only = 1'b1;
      sweep.ctx = 4'hf;
      sweep.mask.ittage = 1'b1;
      sweep.mask.btb = 1'b1;
      sweep.row =
          sram_row_t'(itt_row_pool[$urandom_range(IttageTables-1)][$urandom_range(PoolRows-1)]);
    end
  endtask

  task automatic drain(string phase);
    int cycles;
    @(negedge clk);
    idle_inputs();
    enable   = '1;
    pred_pct = 30;
    cycles   = 0;
    while (!(empty && model_q.size() == 0) && cycles < 3000) begin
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
          $sformatf("%s: slot 0 at %0d, expected %0d", name, entry.slot[0].pos, pos0));
    check(pos1 < 0 ? !entry.slot[1].valid : entry.slot[1].valid && int'(entry.slot[1].pos) == pos1,
          $sformatf("%s: slot 1 at %0d, expected %0d", name, entry.slot[1].pos, pos1));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases

  task automatic phase_directed_btb();
    pc_t a;
    pc_t b;
    pc_t near_target;
    pc_t far_target;
    btb_entry_t entry;
    int first_region;
    $display("phase: directed BTB merges");
    a = pc_t'(38'h12_3456_7000);
    b = pc_t'(38'h12_3456_9010);
    near_target = {a[VaddrBits-1:OffsetBits+1], 20'h0_4321};
    far_target = {18'h2_aaaa, 20'h0_1234};

    // Allocate, then add after, then add before to make three slots
    send(make_update(a, 1, 5, BR_COND, 1'b1, near_target), 1'b0);
    expect_entry("allocate", a, 1, 16, 5, -1);
    send(make_update(a, 1, 9, BR_JAL, 1'b0, near_target), 1'b1);
    expect_entry("add after", a, 1, 16, 5, 9);
    send(make_update(a, 1, 2, BR_COND, 1'b1, near_target), 1'b0);
    expect_entry("three slots", a, 1, 9, 2, 5);

    // Replace at the same position with a far target
    first_region = region_next;
    send(make_update(a, 1, 5, BR_IJMP, 1'b0, far_target), 1'b0);
    entry = entry_of(a, 1);
    check(
        entry.slot[1].kind == BR_IJMP && entry.slot[1].far_target &&
              int'(entry.slot[1].region) == first_region,
        "far slot takes a new region entry");

    // Straddling 32-bit branch at the last parcel
    send(make_update(b, 2, 14, BR_COND, 1'b1, near_target), 1'b0);
    send(make_update(b, 2, 15, BR_JAL, 1'b0, near_target), 1'b1);
    expect_entry("straddle", b, 2, 15, 14, -1);
  endtask

  task automatic phase_directed_bim();
    ol_update_t upd;
    int row;
    int index;
    $display("phase: directed bimodal counters and a silent update");
    upd = '0;
    upd.start = pc_t'(38'h00_0040_0104);
    upd.cond_valid = 2'b11;
    upd.cond_taken = 2'b11;
    index = int'({bim_block_of(upd.start), 1'b0});
    row = index / BimRowBits;
    bim_pred_mem[row] = '0;
    bim_hyst_mem[row] = '0;
    repeat (3) send(upd, 1'b0);
    check(
        bim_pred_mem[row][index%32] && bim_pred_mem[row][index%32+1] &&
              bim_hyst_mem[row][(index%32)/4],
        "counters saturate");
    silent_seen[ArrayBim] = 0;
    send(upd, 1'b0);
    check(silent_seen[ArrayBim] == 1, "a saturated update completes silently");
  endtask

  task automatic phase_directed_tage();
    ol_update_t upd;
    int row;
    tage_tag_t tag;
    $display("phase: directed tagged-table provider, allocation and silent tables");
    upd = '0;
    upd.start = pc_t'(38'h00_0100_0200);
    upd.cond_valid = 2'b01;
    upd.cond_taken = 2'b01;
    upd.meta.tage_read = 1'b1;
    row = tage_row_pool[2][0];
    tag = tage_tag_pool[2][0];
    for (int t = 0; t < TageTables; t++) begin
      upd.meta.tage.row[t]  = tage_row_t'(tage_row_pool[t][0]);
      upd.meta.tage.tag[t]  = tage_tag_pool[t][0];
      upd.meta.tage.u[0][t] = 2'd1;
    end

    // Table 2 provides not taken against a taken bimodal and is wrong, table 4 has u 0 and
    // allocates
    upd.meta.tage.hit[0][2] = 1'b1;
    upd.meta.tage.ctr[0][2] = 3'd1;
    upd.meta.bim_pred[0] = 1'b1;
    upd.meta.tage.u[0][4] = 2'd0;
    tage_mem[2][row][0] = '{tag: tag, ctr: 3'd1, u: 2'd2};
    send(upd, 1'b0);
    check(tage_mem[2][row][0].ctr == 3'd2 && tage_mem[2][row][0].u == 2'd1,
          "provider counts up and loses a useful step");
    check(tage_mem[4][tage_row_pool[4][0]][0] == '{tag: tage_tag_pool[4][0], ctr: 3'd4, u: 2'd0},
          "lowest free table above the provider allocates");
  endtask

  // Send enough updates that find no table to allocate in to wrap the aging count
  task automatic phase_aging();
    ol_update_t upd;
    int aging_before;
    $display("phase: aging count wraps and starts an aging pass");
    aging_before = aging_seen;
    pred_pct = 30;
    for (int i = 0; i < 600; i++) begin
      repeat (3) @(negedge clk);
      idle_inputs();
      upd = no_allocation_update();
      commit_valid = 1'b1;
      commit_upd = upd;
      @(negedge clk);
      idle_inputs();
    end
    drain("aging");
    repeat (3000) @(negedge clk);
    check(aging_seen > aging_before + 500, $sformatf("%0d aging writes", aging_seen - aging_before
          ));
  endtask

  // Refill the tagged tables with u of at least min_u in every entry, so that no row of a pass
  // is silent. Call it only with the queue empty and no pass running, because the engine would
  // otherwise hold copies of the old rows.
  task automatic fill_tage(int min_u);
    for (int t = 0; t < TageTables; t++) begin
      for (int r = 0; r < TageRowsTb; r++) begin
        for (int s = 0; s < 2; s++) begin
          tage_mem[t][r][s] = '{
              tag: tage_tag_pool[t][$urandom_range(PoolTags-1)],
              ctr: 3'($urandom_range(7)),
              u: 2'($urandom_range(3, min_u))
          };
        end
      end
    end
  endtask

  // A tagged-table flush while an aging pass runs must end the pass. Each round starts a pass
  // from reset, lets it write some rows, then discards and sweeps the tables as a FLUSH command
  // does. After the sweep no tagged-table row may be written at all, because no update is
  // queued and the aging count is clear, so a row written back from before the flush shows as a
  // write, and every row must read as swept.
  task automatic phase_aging_flush();
    ol_update_t upd;
    int rounds_hit;
    $display("phase: tagged-table flush in the middle of an aging pass");
    rounds_hit = 0;
    for (int round = 0; round < 4; round++) begin
      automatic int wraps_before;
      automatic int aging_before;
      automatic int target;
      automatic int cycles;
      automatic int mid_pass;
      automatic int rows_dirty;
      automatic int rows_left;

      // Start from reset with every entry useful
      @(negedge clk);
      idle_inputs();
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      fill_tage(2);
      rst_n = 1'b1;
      pred_pct = 40 + 15 * round;

      // Wrap the aging count with updates whose slots find no table to allocate in
      wraps_before = aging_wraps;
      cycles = 0;
      while (aging_wraps == wraps_before && cycles < 4000) begin
        @(negedge clk);
        idle_inputs();
        upd = no_allocation_update();
        upd.new_valid = 1'b0;
        upd.ind_valid = 1'b0;
        upd.meta.sc.used = '0;
        commit_valid = 1'b1;
        commit_upd = upd;
        @(negedge clk);
        idle_inputs();
        cycles += 2;
      end
      check(aging_wraps > wraps_before, $sformatf(
            "aging flush round %0d: aging count wrapped", round));

      // Let the pass write a random number of rows, far fewer than the 3,072 of a whole pass
      aging_before = aging_seen;
      target = $urandom_range(100, 20);
      cycles = 0;
      while (aging_seen - aging_before < target && cycles < 20000) begin
        @(negedge clk);
        cycles++;
      end
      // Count the rows that the pass has still to age
      mid_pass  = aging_seen - aging_before;
      rows_left = 0;
      for (int t = 0; t < TageTables; t++) begin
        for (int r = last_aging_row[t] + 1; r < TageRowsTb; r++) begin
          rows_left += int'(tage_mem[t][r][0].u != 0 || tage_mem[t][r][1].u != 0);
        end
      end
      $display(
          "aging flush round %0d: pass started, %0d aging writes and %0d rows left at the flush in cycle %0d",
          round, mid_pass, rows_left, $time / 10);
      check(mid_pass >= target, $sformatf("aging flush round %0d: an aging pass ran", round));
      check(rows_left > 0, $sformatf("aging flush round %0d: the flush meets a running pass", round
            ));
      rounds_hit += int'(mid_pass >= target);

      // Discard the queued tagged-table work, then sweep both halves of every table
      @(negedge clk);
      discard.tage = 1'b1;
      for (int r = 0; r < SramRows; r++) begin
        @(negedge clk);
        idle_inputs();
        sweep.valid = 1'b1;
        sweep.mask.tage = 1'b1;
        sweep.row = sram_row_t'(r);
        if (r == 0) begin
          flush_watch = 1'b1;
          tage_writes_after_flush = 0;
          aging_after_flush = 0;
        end
      end
      @(negedge clk);
      idle_inputs();

      // Give a pass that survived the flush time to show itself
      repeat (4000) @(negedge clk);
      flush_watch = 1'b0;
      rows_dirty  = 0;
      for (int t = 0; t < TageTables; t++) begin
        for (int r = 0; r < TageRowsTb; r++) begin
          for (int s = 0; s < 2; s++) begin
            rows_dirty += int'(tage_mem[t][r][s] != '{tag: '0, ctr: 3'd3, u: '0});
          end
        end
      end
      $display(
          "aging flush round %0d: %0d tagged-table writes (%0d aging) after the flush, %0d entries not clear",
          round, tage_writes_after_flush, aging_after_flush, rows_dirty);
      check(tage_writes_after_flush == 0, $sformatf(
            "aging flush round %0d: no tagged-table write after the flush", round));
      check(rows_dirty == 0, $sformatf(
            "aging flush round %0d: every tagged-table entry reads as swept", round));
    end
    check(rounds_hit == 4, $sformatf("%0d of 4 flushes met a running aging pass", rounds_hit));

    // Give the later phases tables with useful entries again
    drain("aging flush");
    fill_tage(0);
    pred_pct = 30;
  endtask

  task automatic phase_drops();
    int accepted;
    $display("phase: drops at a full queue");
    @(negedge clk);
    pred_pct = 100;
    pred_pool_pct = 0;
    accepted = 0;

    // Offer two updates a cycle with every port busy and no row returned
    ports_blocked = 1'b1;
    for (int i = 0; i < 10; i++) begin
      drive_cycle(100, 100, 0, 0, 0);
      commit_upd.new_valid = 1'b1;
      @(posedge clk);
      accepted += int'(!commit_drop);
      accepted += int'(!decode_drop);
    end
    check(accepted == QueueDepth, $sformatf(
          "%0d accepted before drops, expected %0d", accepted, QueueDepth));

    // Unblock the ports away from the rising edge, where the design samples its grants
    @(negedge clk);
    ports_blocked = 1'b0;
    drain("drops");
    pred_pool_pct = 80;
  endtask

  // Fill the queue with commit updates that need nearly every array, so that each array's list
  // runs past the five updates held in flops and the rest come from its register file
  task automatic phase_deep_lists();
    $display("phase: full lists in every array");
    for (int round = 0; round < 20; round++) begin
      @(negedge clk);
      ports_blocked = 1'b1;
      for (int i = 0; i < QueueDepth; i++) begin
        drive_cycle(100, 0, 0, 0, 0);
        commit_upd.new_valid = 1'b1;
        commit_upd.cond_valid = 2'b11;
        commit_upd.meta.tage_read = 1'b1;
        commit_upd.meta.sc.used = 2'b11;
        commit_upd.ind_valid = 1'b1;
        commit_upd.meta.itt.read = 1'b1;
      end
      @(negedge clk);
      idle_inputs();
      check(model_q.size() == QueueDepth, "full lists: every place of the queue is taken");
      ports_blocked = 1'b0;
      drain("full lists");
    end
  endtask

  task automatic phase_starve();
    int holds_before;
    $display("phase: starvation hold with prediction on other rows every cycle");
    holds_before = holds_seen;
    pred_pct = 100;
    pred_pool_pct = 0;
    for (int i = 0; i < 2000; i++) drive_cycle(40, 10, 0, 0, 0);
    check(holds_seen > holds_before, "holds raised while prediction takes every cycle");
    drain("starvation");
    pred_pool_pct = 80;
  endtask

  // Measure how many updates of a tight loop are dropped when prediction reads the loop's own
  // rows every cycle
  task automatic phase_tight_loop();
    ol_update_t upd;
    int drops_before;
    $display("phase: tight loop, one update a cycle on the rows prediction reads");
    drops_before = drops_seen;
    pred_pct = 100;
    upd = random_update(UPD_COMMIT);
    upd.new_valid = 1'b0;
    upd.cond_valid = 2'b11;
    upd.ind_valid = 1'b1;
    upd.meta.itt.read = 1'b1;
    upd.meta.sc.used = 2'b11;
    loop_upd = upd;
    loop_mode = 1'b1;
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk);
      idle_inputs();
      commit_valid = 1'b1;
      upd.cond_taken = 2'($urandom_range(3));
      commit_upd = upd;
    end
    loop_mode = 1'b0;
    $display("tight loop: %0d of 3000 updates dropped", drops_seen - drops_before);
    check(drops_seen - drops_before < 30, "the engine keeps up with a tight loop");
    drain("tight loop");
  endtask

  task automatic phase_random(string name, int cycles, int commit_pct, int decode_pct,
                              int pred_percent, int discard_pct, int disable_pct, int sweep_pct);
    $display("phase: %s, %0d cycles", name, cycles);
    pred_pct = pred_percent;
    for (int i = 0; i < cycles; i++) begin
      if (i % 500 == 0) pred_pct = $urandom_range(pred_percent, 100);
      drive_cycle(commit_pct, decode_pct, discard_pct, disable_pct, sweep_pct);
    end
    drain(name);
  endtask

  task automatic phase_reset();
    $display("phase: reset in mid-traffic");
    pred_pct = 60;
    repeat (200) drive_cycle(60, 30, 0, 0, 0);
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

  // Fill the arrays with contents that the pools hit
  task automatic fill_arrays();
    for (int s = 0; s < BtbSets; s++) begin
      btb_vld[s] = '0;
      btb_victim[s] = 0;
      for (int w = 0; w < BtbWays; w++) btb_mem[s][w] = '0;
    end
    for (int i = 0; i < RegionEntries; i++) region_mem[i] = '{upper: 18'h3_ffff, ctx: 4'hf};
    for (int r = 0; r < SramRows; r++) begin
      bim_pred_mem[r] = $urandom;
      bim_hyst_mem[r] = 8'($urandom);
      for (int f = 0; f < ScFields; f++) begin
        sc_mem[r][f] = $urandom_range(3) == 0 ? ($urandom_range(1) != 0 ? 8'd31 : 8'he0) :
            8'($signed($urandom_range(63)) - 32);
      end
      for (int j = 0; j < IttageTables; j++) begin
        itt_mem[j][r] = '{
            valid: 1'($urandom_range(1)),
            tag: itt_tag_pool[j][$urandom_range(PoolTags-1)],
            ctx: $urandom_range(3) == 0 ? 4'hf : ctx_id_t'($urandom_range(3)),
            target: {2'($urandom_range(3)), 23'h12_3456},
            conf: 2'($urandom_range(3)),
            u: 1'($urandom_range(1))
        };
      end
    end
    for (int t = 0; t < TageTables; t++) begin
      for (int r = 0; r < TageRowsTb; r++) begin
        for (int s = 0; s < 2; s++) begin
          tage_mem[t][r][s] = '{
              tag: tage_tag_pool[t][$urandom_range(PoolTags-1)],
              ctr: 3'($urandom_range(7)),
              u: 2'($urandom_range(3))
          };
        end
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    aging_seen = 0;
    flush_watch = 1'b0;
    tage_writes_after_flush = 0;
    aging_after_flush = 0;
    drops_seen = 0;
    holds_seen = 0;
    region_next = 0;
    for (int a = 0; a < Arrays; a++) begin
      writes_seen[a] = 0;
      silent_seen[a] = 0;
    end

    // Build address, row and tag pools that collide
    for (int i = 0; i < 24; i++) begin
      start_pool[i] = pc_t'({$urandom, $urandom});
      if (i >= 8 && i < 16) start_pool[i][18:1] = start_pool[i-8][18:1];
      if (i >= 16) start_pool[i][24:5] = start_pool[i-16][24:5];
    end
    for (int i = 0; i < 20; i++) upper_pool[i] = upper_t'($urandom);
    for (int i = 0; i < PoolRows; i++) begin
      sc_row_pool[i] = $urandom_range(255);
      for (int t = 0; t < TageTables; t++) tage_row_pool[t][i] = $urandom_range(511);
      for (int j = 0; j < IttageTables; j++) itt_row_pool[j][i] = $urandom_range(255);
    end
    for (int i = 0; i < PoolTags; i++) begin
      for (int t = 0; t < TageTables; t++) begin
        tage_tag_pool[t][i] = tage_tag_t'($urandom) & tage_tag_t'((1 << TageTagBits[t]) - 1);
      end
      for (int j = 0; j < IttageTables; j++) itt_tag_pool[j][i] = itt_tag_t'($urandom);
    end
    fill_arrays();

    enable = '1;
    pred_pct = 30;
    pred_pool_pct = 80;
    loop_mode = 1'b0;
    ports_blocked = 1'b0;
    idle_inputs();
    commit_upd = '0;
    decode_upd = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase_directed_btb();
    phase_directed_bim();
    phase_directed_tage();
    phase_aging();
    phase_aging_flush();
    phase_drops();
    phase_deep_lists();
    phase_starve();
    phase_tight_loop();
    phase_random("random traffic, light prediction", RandomCycles / 4, 60, 20, 10, 0, 0, 0);
    phase_random("random traffic, busy prediction", RandomCycles / 4, 60, 20, 60, 0, 0, 5);
    phase_random("random traffic, discards, disables and sweeps", RandomCycles / 4, 70, 30, 40, 5,
                 3, 10);
    phase_reset();
    phase_random("random traffic after reset", RandomCycles / 4, 80, 30, 30, 2, 1, 5);

    $display("checked: %0d BTB, %0d bimodal, %0d corrector writes", writes_seen[ArrayBtb],
             writes_seen[ArrayBim], writes_seen[ArraySc]);
    for (int t = 0; t < TageTables; t++) begin
      $display("checked: table %0d, %0d writes, %0d silent", t, writes_seen[ArrayTage+t],
               silent_seen[ArrayTage+t]);
    end
    for (int j = 0; j < IttageTables; j++) begin
      $display("checked: indirect table %0d, %0d writes, %0d silent", j, writes_seen[ArrayItt+j],
               silent_seen[ArrayItt+j]);
    end
    $display("checked: %0d aging writes, %0d drops, %0d holds, %0d bimodal silent", aging_seen,
             drops_seen, holds_seen, silent_seen[ArrayBim]);
    check(writes_seen[ArrayBtb] > 1000 && writes_seen[ArrayBim] > 1000 && drops_seen > 100,
          "random phases reached BTB and bimodal writes and drops");
    check(
        writes_seen[ArrayTage+5] > 100 && writes_seen[ArraySc] > 100 &&
              writes_seen[ArrayItt+2] > 100,
        "random phases reached the other arrays");
    check(silent_seen[ArrayTage] > 10 && silent_seen[ArraySc] > 10 && silent_seen[ArrayItt] > 10,
          "random phases reached silent completions");
    check(aging_seen > 0, "an aging pass ran");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "update unit test failed");
    $finish;
  end

endmodule
