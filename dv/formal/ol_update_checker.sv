// Update queue checker

module ol_update_checker
  import ol_pkg::*;
#(
    parameter int unsigned Depth = UpdateQueue,
    // Oldest update's wait in cycles: up to ten request cycles for its read (eight refused,
    // the hold and the free cycle after it), the cycle of the returning row, and ten more for
    // its write, plus the cycle in which it becomes the oldest
    parameter int unsigned WaitBound = 22,
    localparam int unsigned ArrayBtb = 0,
    localparam int unsigned ArrayBim = 1,
    localparam int unsigned ArraySc = 2,
    localparam int unsigned ArrayTage = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,
    input ol_sweep_t       sweep_i,

    input logic       commit_valid_i,
    input ol_update_t commit_i,
    input logic       decode_valid_i,
    input ol_update_t decode_i,
    input logic       commit_drop_o,
    input logic       decode_drop_o,

    input ol_btb_upd_req_t                     btb_req_o,
    input ol_btb_upd_rsp_t                     btb_rsp_i,
    input ol_bim_upd_req_t                     bim_req_o,
    input ol_bim_upd_rsp_t                     bim_rsp_i,
    input ol_tage_upd_req_t [  TageTables-1:0] tage_req_o,
    input ol_tage_upd_rsp_t [  TageTables-1:0] tage_rsp_i,
    input ol_sc_upd_req_t                      sc_req_o,
    input ol_sc_upd_rsp_t                      sc_rsp_i,
    input ol_itt_upd_req_t  [IttageTables-1:0] itt_req_o,
    input ol_itt_upd_rsp_t  [IttageTables-1:0] itt_rsp_i,

    input logic                    hold_o,
    input logic                    bim_silent_o,
    input logic [  TageTables-1:0] tage_silent_o,
    input logic                    sc_silent_o,
    input logic [IttageTables-1:0] itt_silent_o,
    input logic [      CtxIds-1:0] ctx_in_use_o,

    input logic [ArrayTage+TageTables+IttageTables-1:0] commit_need,
    input logic [                    $clog2(Depth)-1:0] commit_slot,
    input logic [                    $clog2(Depth)-1:0] decode_slot
);

  localparam int unsigned ArrayItt = ArrayTage + TageTables;
  localparam int unsigned Arrays = ArrayItt + IttageTables;
  localparam int unsigned RowBits = 9;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned SlotBits = $clog2(Depth);
  localparam int unsigned WaitBits = $clog2(WaitBound + 2);
  localparam int unsigned IttUpperLow = IttTargetBits + 1;
  localparam int unsigned HoldWaits = 8;

  typedef logic [Arrays-1:0] array_mask_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [WaitBits-1:0] wait_t;

  // Name the arrays an arriving commit update has work on
  function automatic array_mask_t commit_needs(ol_update_t upd);
    array_mask_t need;
    tage_pick_t pick;
    logic found;
    logic [IttageTables-1:0] provider;
    logic itt_missed;
    need = '0;
    need[ArrayBtb] = upd.new_valid;
    need[ArrayBim] = |upd.cond_valid;
    need[ArraySc] = |(upd.cond_valid & upd.meta.sc.used);

    // Name the provider, the used alternate and the allocation or decrement tables
    for (int s = 0; s < 2; s++) begin
      pick = tage_pick(upd.meta.tage, s, upd.meta.bim_pred[s], upd.meta.bim_hyst[s]);
      if (upd.meta.tage_read && upd.cond_valid[s]) begin
        for (int t = 0; t < TageTables; t++) begin
          if (pick.provider == tage_prov_t'(t + 1)) need[ArrayTage+t] = 1'b1;
          if (pick.use_alt && pick.alt == tage_prov_t'(t + 1)) need[ArrayTage+t] = 1'b1;
        end
        if (pick.dir != upd.cond_taken[s] && pick.provider != tage_prov_t'(TageTables)) begin
          found = 1'b0;
          for (int t = 0; t < TageTables; t++) begin
            if (tage_prov_t'(t + 1) > pick.provider && !found && upd.meta.tage.u[s][t] == '0) begin
              need[ArrayTage+t] = 1'b1;
              found = 1'b1;
            end
          end
          for (int t = 0; t < TageTables; t++) begin
            if (!found && tage_prov_t'(t + 1) > pick.provider) need[ArrayTage+t] = 1'b1;
          end
        end
      end
    end

    // Name the indirect provider and the allocation or useful-clear tables
    provider = '0;
    for (int j = 0; j < IttageTables; j++) begin
      if (upd.meta.itt.hit[j]) provider = IttageTables'(1) << j;
    end
    itt_missed = upd.meta.itt.target != upd.ind_target &&
        upd.ind_target[VaddrBits-1:IttUpperLow] == upd.start[VaddrBits-1:IttUpperLow] &&
        !provider[IttageTables-1];
    if (upd.ind_valid && upd.meta.itt.read) begin
      found = 1'b0;
      for (int j = 0; j < IttageTables; j++) begin
        if (provider[j]) need[ArrayItt+j] = 1'b1;
      end
      for (int j = 0; j < IttageTables; j++) begin
        if (itt_missed && provider < (1 << j) && !found && !upd.meta.itt.u[j]) begin
          need[ArrayItt+j] = 1'b1;
          found = 1'b1;
        end
      end
      for (int j = 0; j < IttageTables; j++) begin
        if (itt_missed && !found && provider < (1 << j)) need[ArrayItt+j] = 1'b1;
      end
    end
    return need;
  endfunction

  // Name the row of each array that an update works on
  function automatic row_t [Arrays-1:0] rows_of(ol_update_t upd);
    row_t [Arrays-1:0] rows;
    rows = '0;
    rows[ArrayBtb] = row_t'(btb_set_of(upd.start));
    rows[ArrayBim] = row_t'(bim_block_of(upd.start) >> (BimIdxBits - 1 - SramRowBits));
    rows[ArraySc] = row_t'(upd.meta.sc.row);
    for (int t = 0; t < TageTables; t++) rows[ArrayTage+t] = row_t'(upd.meta.tage.row[t]);
    for (int j = 0; j < IttageTables; j++) rows[ArrayItt+j] = row_t'(upd.meta.itt.row[j]);
    return rows;
  endfunction

  // Gather the port view per array
  array_mask_t kill;
  array_mask_t sweeping;
  array_mask_t req_valid;
  array_mask_t req_write;
  array_mask_t gnt;
  array_mask_t rdata_valid;
  array_mask_t silent;
  array_mask_t free_port;
  row_t [Arrays-1:0] req_row;
  row_t [Arrays-1:0] rdata_row;
  array_mask_t complete;
  array_mask_t write_done;
  logic hold_q;

  always_comb begin
    kill = '0;
    kill[ArrayBtb] = discard_i.btb || !enable_i.btb;
    kill[ArrayBim] = discard_i.tage || !enable_i.tage;
    kill[ArraySc] = discard_i.sc || !enable_i.sc;
    kill[ArrayTage+:TageTables] = {TageTables{discard_i.tage || !enable_i.tage}};
    kill[ArrayItt+:IttageTables] = {IttageTables{discard_i.ittage || !enable_i.ittage}};
    sweeping = '0;
    sweeping[ArrayBtb] = sweep_i.valid && sweep_i.mask.btb;
    sweeping[ArrayBim] = sweep_i.valid && sweep_i.mask.tage;
    sweeping[ArraySc] = sweep_i.valid && sweep_i.mask.sc;
    sweeping[ArrayTage+:TageTables] = {TageTables{sweep_i.valid && sweep_i.mask.tage}};
    sweeping[ArrayItt+:IttageTables] = {IttageTables{sweep_i.valid && sweep_i.mask.ittage}};

    // Collect the port signals
    req_valid[ArrayBtb] = btb_req_o.valid;
    req_write[ArrayBtb] = btb_req_o.write;
    req_row[ArrayBtb] = row_t'(btb_req_o.set);
    gnt[ArrayBtb] = btb_rsp_i.gnt;
    rdata_valid[ArrayBtb] = btb_rsp_i.rdata_valid;
    rdata_row[ArrayBtb] = row_t'(btb_rsp_i.rdata_set);
    silent[ArrayBtb] = 1'b0;
    req_valid[ArrayBim] = bim_req_o.valid;
    req_write[ArrayBim] = bim_req_o.write;
    req_row[ArrayBim] = row_t'(bim_req_o.row);
    gnt[ArrayBim] = bim_rsp_i.gnt;
    rdata_valid[ArrayBim] = bim_rsp_i.rdata_valid;
    rdata_row[ArrayBim] = row_t'(bim_rsp_i.rdata_row);
    silent[ArrayBim] = bim_silent_o;
    req_valid[ArraySc] = sc_req_o.valid;
    req_write[ArraySc] = sc_req_o.write;
    req_row[ArraySc] = row_t'(sc_req_o.row);
    gnt[ArraySc] = sc_rsp_i.gnt;
    rdata_valid[ArraySc] = sc_rsp_i.rdata_valid;
    rdata_row[ArraySc] = row_t'(sc_rsp_i.rdata_row);
    silent[ArraySc] = sc_silent_o;
    for (int t = 0; t < TageTables; t++) begin
      req_valid[ArrayTage+t] = tage_req_o[t].valid;
      req_write[ArrayTage+t] = tage_req_o[t].write;
      req_row[ArrayTage+t] = row_t'(tage_req_o[t].row);
      gnt[ArrayTage+t] = tage_rsp_i[t].gnt;
      rdata_valid[ArrayTage+t] = tage_rsp_i[t].rdata_valid;
      rdata_row[ArrayTage+t] = row_t'(tage_rsp_i[t].rdata_row);
      silent[ArrayTage+t] = tage_silent_o[t];
    end
    for (int j = 0; j < IttageTables; j++) begin
      req_valid[ArrayItt+j] = itt_req_o[j].valid;
      req_write[ArrayItt+j] = itt_req_o[j].write;
      req_row[ArrayItt+j] = row_t'(itt_req_o[j].row);
      gnt[ArrayItt+j] = itt_rsp_i[j].gnt;
      rdata_valid[ArrayItt+j] = itt_rsp_i[j].rdata_valid;
      rdata_row[ArrayItt+j] = row_t'(itt_rsp_i[j].rdata_row);
      silent[ArrayItt+j] = itt_silent_o[j];
    end

    // Count update writes, leaving out aging rewrites
    write_done = req_valid & req_write & gnt;
    for (int t = 0; t < TageTables; t++) begin
      if (tage_req_o[t].aging) write_done[ArrayTage+t] = 1'b0;
    end
    complete = write_done | silent;

    // Mark the cycles in which a held S1 leaves each macro free
    free_port = '0;
    free_port[ArrayBtb] = hold_o && (hold_q || !enable_i.waypred);
    free_port[ArrayBim] = hold_o;
    free_port[ArraySc] = hold_q;
    free_port[ArrayTage+:TageTables] = {TageTables{hold_o}};
    free_port[ArrayItt+:IttageTables] = {IttageTables{hold_q}};
  end

  // Keep the work of the queued updates in their slots
  array_mask_t pend_q[Depth];
  count_t ahead_q[Depth][Arrays];
  ctx_id_t ctx_q[Depth];

  logic commit_want;
  logic commit_in;
  logic decode_in;
  array_mask_t commit_rules;
  array_mask_t commit_work;
  array_mask_t decode_work;
  count_t outstanding[Arrays];
  array_mask_t owner_found;
  logic commit_slot_found;
  logic decode_slot_found;
  array_mask_t pend_next[Depth];
  count_t ahead_next[Depth][Arrays];

  assign commit_want = commit_valid_i && (commit_i.new_valid || |commit_i.cond_valid ||
                                          (commit_i.ind_valid && commit_i.meta.itt.read));
  assign commit_in = commit_want && !commit_drop_o;
  assign decode_in = decode_valid_i && !decode_drop_o;
  assign commit_rules = commit_needs(commit_i);
  assign commit_work = commit_in ? commit_need & ~kill : '0;
  assign decode_work = decode_in && !kill[ArrayBtb] ? array_mask_t'(1 << ArrayBtb) : '0;

  // Find the oldest update of each array
  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      outstanding[a] = '0;
      owner_found[a] = 1'b0;
      for (int i = 0; i < Depth; i++) begin
        outstanding[a] += count_t'(pend_q[i][a]);
        if (pend_q[i][a] && ahead_q[i][a] == '0) begin
          owner_found[a] = 1'b1;
        end
      end
    end
  end

  // Retire completed work, clear killed work, then place the arrivals behind the rest
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      pend_next[i] = pend_q[i] & ~kill;
      for (int a = 0; a < Arrays; a++) begin
        ahead_next[i][a] = ahead_q[i][a];
        if (complete[a] && pend_q[i][a]) begin
          if (ahead_q[i][a] == '0) pend_next[i][a] = 1'b0;
          else ahead_next[i][a] = ahead_q[i][a] - count_t'(1);
        end
      end
    end
    for (int a = 0; a < Arrays; a++) begin
      if (commit_work[a]) begin
        pend_next[commit_slot][a]  = 1'b1;
        ahead_next[commit_slot][a] = outstanding[a] - count_t'(complete[a] && owner_found[a]);
      end
      if (decode_work[a]) begin
        pend_next[decode_slot][a] = 1'b1;
        ahead_next[decode_slot][a] = outstanding[a] - count_t'(complete[a] && owner_found[a]) +
            count_t'(commit_work[a]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) begin
        pend_q[i] <= '0;
        for (int a = 0; a < Arrays; a++) ahead_q[i][a] <= '0;
      end
    end else begin
      for (int i = 0; i < Depth; i++) begin
        pend_q[i] <= pend_next[i];
        for (int a = 0; a < Arrays; a++) ahead_q[i][a] <= ahead_next[i][a];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_in) begin
      ctx_q[commit_slot] <= commit_i.ctx;
    end
    if (decode_in) begin
      ctx_q[decode_slot] <= decode_i.ctx;
    end
  end

  // Hold each place until its update and every older one have finished
  logic [Depth-1:0] held_q;
  logic [Depth-1:0] older_q[Depth];
  logic [Depth-1:0] held_now;
  logic [Depth-1:0] older_now[Depth];
  logic [Depth-1:0] finished;
  logic [Depth-1:0] release_place;
  count_t occupancy;

  always_comb begin
    occupancy = '0;
    for (int i = 0; i < Depth; i++) occupancy += count_t'(held_q[i]);

    // Add the arrivals behind every held place
    held_now = held_q;
    for (int i = 0; i < Depth; i++) older_now[i] = older_q[i] & held_q;
    if (commit_in) begin
      held_now[commit_slot]  = 1'b1;
      older_now[commit_slot] = held_q;
    end
    if (decode_in) begin
      held_now[decode_slot]  = 1'b1;
      older_now[decode_slot] = held_q;
      if (commit_in) older_now[decode_slot][commit_slot] = 1'b1;
    end

    // Free the finished places that no unfinished place precedes
    for (int i = 0; i < Depth; i++) finished[i] = pend_next[i] == '0;
    for (int i = 0; i < Depth; i++) begin
      release_place[i] = held_now[i] && finished[i] && (older_now[i] & ~finished) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      for (int i = 0; i < Depth; i++) older_q[i] <= '0;
    end else begin
      held_q <= held_now & ~release_place;
      for (int i = 0; i < Depth; i++) older_q[i] <= older_now[i];
    end
  end

  // Keep the updates waiting on each array in queue order
  row_t fifo_row_q[Arrays][Depth];
  row_t [Arrays-1:0] commit_rows;
  row_t [Arrays-1:0] decode_rows;
  slot_t fifo_head_q[Arrays];
  count_t fifo_count_q[Arrays];
  array_mask_t fifo_row_ok;

  assign commit_rows = rows_of(commit_i);
  assign decode_rows = rows_of(decode_i);

  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      fifo_row_ok[a] = fifo_row_q[a][fifo_head_q[a]] == req_row[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < Arrays; a++) begin
        fifo_head_q[a]  <= '0;
        fifo_count_q[a] <= '0;
      end
    end else begin
      for (int a = 0; a < Arrays; a++) begin
        if (kill[a]) begin
          fifo_count_q[a] <= '0;
        end else begin
          fifo_head_q[a] <= fifo_head_q[a] + slot_t'(complete[a] && fifo_count_q[a] != '0);
          fifo_count_q[a] <= fifo_count_q[a] - count_t'(complete[a] && fifo_count_q[a] != '0) +
              count_t'(commit_work[a]) + count_t'(decode_work[a]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < Arrays; a++) begin
      if (commit_work[a]) begin
        fifo_row_q[a][fifo_head_q[a]+slot_t'(fifo_count_q[a])] <= commit_rows[a];
      end
      if (decode_work[a]) begin
        fifo_row_q[a][fifo_head_q[a]+slot_t'(fifo_count_q[a])+slot_t'(commit_work[a])] <=
            decode_rows[a];
      end
    end
  end

  // Find the arrivals' slots free of held places
  assign commit_slot_found = !held_q[commit_slot];
  assign decode_slot_found = !held_q[decode_slot] && !(commit_in && decode_slot == commit_slot);

  // Decide the expected drops from the places held at the start of the cycle
  logic commit_full;
  logic decode_full;
  assign commit_full = occupancy == count_t'(Depth);
  assign decode_full = occupancy + count_t'(commit_in) >= count_t'(Depth);

  // Check the contexts of queued updates
  logic ctx_held;
  always_comb begin
    ctx_held = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (held_q[i] && !ctx_in_use_o[ctx_q[i]]) ctx_held = 1'b0;
    end
  end

  // Time the wait of each array's oldest update
  array_mask_t read_owed_q;
  row_t [Arrays-1:0] read_row_q;
  array_mask_t unfair;
  wait_t wait_q[Arrays];

  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      unfair[a] = (free_port[a] && req_valid[a] && !gnt[a]) ||
          (read_owed_q[a] && !(rdata_valid[a] && rdata_row[a] == read_row_q[a]));
    end
  end

  always_ff @(posedge clk_i) read_row_q <= req_row;

  // Follow the oldest update from its returned read to its write
  array_mask_t oldest_waiting;
  array_mask_t oldest_arriving;
  array_mask_t oldest_idle;
  array_mask_t request_ok;
  array_mask_t write_due_q;

  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      oldest_waiting[a] = fifo_count_q[a] != '0;
      oldest_arriving[a] = rdata_valid[a] && rdata_row[a] == fifo_row_q[a][fifo_head_q[a]];
      oldest_idle[a] = oldest_waiting[a] && !kill[a] && !sweeping[a] && !req_valid[a] &&
          !complete[a] && !read_owed_q[a] && !oldest_arriving[a];
      request_ok[a] = !req_valid[a] || fifo_count_q[a] == '0 || fifo_row_ok[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_due_q <= '0;
    end else begin
      write_due_q <= read_owed_q & oldest_arriving & oldest_waiting & ~kill & ~sweeping;
    end
  end

  // Count the refused requests of each array's oldest update
  typedef logic [$clog2(HoldWaits):0] starve_t;

  starve_t starve_q[Arrays];
  array_mask_t starve_wait;
  array_mask_t starve_reset;
  array_mask_t hold_due_next;
  array_mask_t hold_due_q;

  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      starve_wait[a] = fifo_count_q[a] != '0 && req_valid[a] && !gnt[a] && !kill[a];
      starve_reset[a] = fifo_count_q[a] == '0 || (req_valid[a] && gnt[a]) || complete[a] || kill[a];
      hold_due_next[a] = starve_wait[a] && starve_q[a] == starve_t'(HoldWaits - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_due_q <= '0;
      for (int a = 0; a < Arrays; a++) starve_q[a] <= '0;
    end else begin
      for (int a = 0; a < Arrays; a++) begin
        hold_due_q[a] <= hold_due_next[a];
        if (starve_reset[a] || hold_due_next[a]) begin
          starve_q[a] <= '0;
        end else if (starve_wait[a]) begin
          starve_q[a] <= starve_q[a] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      read_owed_q <= '0;
      for (int a = 0; a < Arrays; a++) wait_q[a] <= '0;
    end else begin
      hold_q <= hold_o;
      read_owed_q <= req_valid & ~req_write & gnt;
      for (int a = 0; a < Arrays; a++) begin
        if (fifo_count_q[a] == '0 || complete[a] || kill[a] || sweeping[a] || unfair[a]) begin
          wait_q[a] <= '0;
        end else if (wait_q[a] <= wait_t'(WaitBound)) begin
          wait_q[a] <= wait_q[a] + wait_t'(1);
        end
      end
    end
  end

  // Assertions
`ifndef OL_FORMAL_ARRAYS
  `define OL_FORMAL_ARRAYS '1
`endif
  localparam array_mask_t CheckArrays = `OL_FORMAL_ARRAYS;

`ifdef FORMAL
`ifdef OL_FORMAL_RULES
  NeedFollowsRules_A :
  assert property (@(posedge clk_i) !rst_ni || !commit_want || commit_need == commit_rules);
`elsif OL_FORMAL_QUEUE
  CommitDropWhenFull_A :
  assert property (@(posedge clk_i) !rst_ni || commit_drop_o == (commit_want && commit_full));

  DecodeDropWhenFull_A :
  assert property (@(posedge clk_i) !rst_ni || decode_drop_o == (decode_valid_i && decode_full));

  ArrivalFindsPlace_A :
  assert property (@(posedge clk_i) !rst_ni ||
                   ((!commit_in || commit_slot_found) && (!decode_in || decode_slot_found)));

  QueuedContextHeld_A :
  assert property (@(posedge clk_i) !rst_ni || ctx_held);
`else
  for (genvar t = 0; t < TageTables; t++) begin : g_aging
    if (CheckArrays[ArrayTage+t]) begin : g_check
      AgingOnlyIdle_A :
      assert property (@(posedge clk_i) !rst_ni || !tage_req_o[t].aging ||
                       fifo_count_q[ArrayTage+t] == '0);
    end
  end

  for (genvar a = 0; a < Arrays; a++) begin : g_array
    if (CheckArrays[a]) begin : g_check
      CompleteHasOwner_A :
      assert property (@(posedge clk_i) !rst_ni || !complete[a] || fifo_count_q[a] != '0);

      OneCompletion_A :
      assert property (@(posedge clk_i) !rst_ni || !(write_done[a] && silent[a]));

      WriteInOrder_A :
      assert property (@(posedge clk_i) !rst_ni || !write_done[a] || fifo_row_ok[a]);

      NoWorkAfterKill_A :
      assert property (@(posedge clk_i) !rst_ni || !kill[a] || !complete[a]);

      HoldOnStarve_A :
      assert property (@(posedge clk_i) !rst_ni || !hold_due_q[a] || hold_o);

      RequestInOrder_A :
      assert property (@(posedge clk_i) !rst_ni || request_ok[a]);

      OldestRequests_A :
      assert property (@(posedge clk_i) !rst_ni || !oldest_idle[a]);

      ReadLeadsToWrite_A :
      assert property (@(posedge clk_i) !rst_ni || !write_due_q[a] || kill[a] || sweeping[a] ||
                       complete[a] || (req_valid[a] && req_write[a]));

`ifndef OL_FORMAL_SHALLOW
      OldestProgress_A :
      assert property (@(posedge clk_i) !rst_ni || wait_q[a] <= wait_t'(WaitBound));
`endif
    end
  end
`endif
`else
  NeedFollowsRules_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_want |-> commit_need == commit_rules);

  // Count the drops and fail the run on any drop with a place free
  int unsigned drops = 0;
  int unsigned early_drops = 0;

  always @(posedge clk_i) begin
    if (rst_ni) drops <= drops + 32'(commit_drop_o) + 32'(decode_drop_o);
  end

  CommitDropOnlyFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_drop_o |-> commit_full)
  else early_drops++;

  DecodeDropOnlyFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_drop_o |-> decode_full)
  else early_drops++;

  final begin
    $display("checker: %0d drops, %0d with fewer than %0d places held", drops, early_drops, Depth);
    if (early_drops != 0) $error("updates dropped while the queue had a free place");
  end

  CommitFullDrops_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_want && commit_full |-> commit_drop_o);

  DecodeFullDrops_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decode_valid_i && decode_full |-> decode_drop_o);

  ArrivalFindsPlace_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!commit_in || commit_slot_found) && (!decode_in || decode_slot_found));

  QueuedContextHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_held);

  for (genvar t = 0; t < TageTables; t++) begin : g_aging
    AgingOnlyIdle_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tage_req_o[t].aging |-> fifo_count_q[ArrayTage+t] == '0);
  end

  for (genvar a = 0; a < Arrays; a++) begin : g_array
    CompleteHasOwner_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) complete[a] |-> fifo_count_q[a] != '0);

    OneCompletion_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_done[a] |-> !silent[a]);

    WriteInOrder_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_done[a] |-> fifo_row_ok[a]);

    NoWorkAfterKill_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) kill[a] |-> !complete[a]);

    HoldOnStarve_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_due_q[a] |-> hold_o);

    RequestInOrder_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) request_ok[a]);

    OldestRequests_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !oldest_idle[a]);

    ReadLeadsToWrite_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     write_due_q[a] && !kill[a] && !sweeping[a] |->
                     complete[a] || (req_valid[a] && req_write[a]));

    OldestProgress_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[a] <= wait_t'(WaitBound));
  end
`endif

endmodule
