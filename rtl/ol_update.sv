// Update queue and training writes

module ol_update
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type btb_req_t = ol_btb_upd_req_t,
    parameter type btb_rsp_t = ol_btb_upd_rsp_t,
    parameter type bim_req_t = ol_bim_upd_req_t,
    parameter type bim_rsp_t = ol_bim_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,

    // Arriving updates
    input  logic       commit_valid_i,
    input  ol_update_t commit_i,
    input  logic       decode_valid_i,
    input  ol_update_t decode_i,
    output logic       commit_drop_o,
    output logic       decode_drop_o,

    // BTB training port and region lookup
    output btb_req_t    btb_req_o,
    input  btb_rsp_t    btb_rsp_i,
    output upper_t      region_upper_o,
    output ctx_id_t     region_ctx_o,
    input  logic        region_hit_i,
    input  region_idx_t region_idx_i,

    // Bimodal training port
    output bim_req_t bim_req_o,
    input  bim_rsp_t bim_rsp_i,

    // Status
    output logic              empty_o,
    output logic [CtxIds-1:0] ctx_in_use_o
);

  localparam int unsigned QueueDepth = Cfg.update_queue;
  localparam int unsigned QueueIdxBits = $clog2(QueueDepth);
  localparam int unsigned BimPredSelBits = $clog2(BimRowBits);
  localparam int unsigned BimHystSelBits = $clog2(BimHystRowBits);

  typedef logic [QueueIdxBits-1:0] queue_idx_t;
  typedef logic [QueueIdxBits:0] queue_count_t;
  typedef logic [QueueDepth-1:0] queue_mask_t;
  typedef logic [BimRowBits-1:0] bim_pred_row_t;
  typedef logic [BimHystRowBits-1:0] bim_hyst_row_t;

  // Fields kept per queued update
  typedef struct packed {
    pc_t        start;
    ctx_id_t    ctx;
    logic [1:0] cond_valid;
    logic [1:0] cond_taken;
    parcel_t    new_pos;
    br_kind_t   new_kind;
    logic       new_rvc;
    pc_t        new_target;
  } queue_entry_t;

  // Merged BTB row waiting for its write
  typedef struct packed {
    queue_idx_t idx;
    btb_set_t   set;
    logic       alloc;
    btb_way_t   way;
    btb_entry_t entry;
    logic       new_far;
    logic       new_kept;
    logic       new_slot;
    upper_t     upper;
  } btb_write_t;

  // Merged bimodal row waiting for its write
  typedef struct packed {
    queue_idx_t    idx;
    sram_row_t     row;
    bim_pred_row_t pred;
    bim_hyst_row_t hyst;
  } bim_write_t;

  // Offset from head of the first set bit, QueueDepth when none is set
  function automatic queue_count_t first_from_head(queue_mask_t mask, queue_idx_t head);
    queue_count_t offset;
    offset = queue_count_t'(QueueDepth);
    for (int k = QueueDepth - 1; k >= 0; k--) begin
      if (mask[head+queue_idx_t'(k)]) begin
        offset = queue_count_t'(k);
      end
    end
    return offset;
  endfunction

  // Merge helpers take whole records and use only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic upper_t upper_of(pc_t pc);
    return pc[VaddrBits-1:OffsetBits+1];
  endfunction

  // BTB merge of one update into the set read for it
  function automatic btb_write_t btb_merge(queue_entry_t upd, queue_idx_t idx,
                                           btb_entry_t [BtbWays-1:0] rdata,
                                           logic [BtbWays-1:0] rvalid);
    btb_write_t               result;
    logic       [BtbWays-1:0] match;
    btb_entry_t               base;
    btb_entry_t               entry;
    btb_slot_t                slot_new;
    logic                     straddle;
    logic                     keep_new;

    result = '0;
    result.idx = idx;
    result.set = btb_set_of(upd.start);
    result.upper = upper_of(upd.new_target);

    // Find the lowest way holding this block and context
    for (int w = 0; w < BtbWays; w++) begin
      match[w] = rvalid[w] && rdata[w].tag == btb_tag_of(upd.start) && rdata[w].ctx == upd.ctx;
    end
    result.alloc = ~|match;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (match[w]) begin
        result.way = btb_way_t'(w);
      end
    end

    // Start from the hit entry or from an empty one
    if (result.alloc) begin
      base = '0;
      base.tag = btb_tag_of(upd.start);
      base.ctx = upd.ctx;
      base.len = blk_len_t'(BlockParcels);
    end else begin
      base = rdata[result.way];
    end

    // Build the new slot, returns keep no target
    slot_new = '0;
    slot_new.valid = 1'b1;
    slot_new.pos = upd.new_pos;
    slot_new.kind = upd.new_kind;
    slot_new.rvc = upd.new_rvc;
    if (!is_ret(upd.new_kind)) begin
      slot_new.offset = upd.new_target[OffsetBits:1];
      slot_new.far_target = upper_of(upd.new_target) != upper_of(upd.start);
    end

    // Place the new slot in position order, a third slot sets the length
    entry = base;
    keep_new = 1'b0;
    straddle = !upd.new_rvc && upd.new_pos == parcel_t'(BlockParcels - 1);
    if (straddle) begin
      entry.len = blk_len_t'(BlockParcels - 1);
      for (int s = 0; s < 2; s++) begin
        if (base.slot[s].valid && base.slot[s].pos == parcel_t'(BlockParcels - 1)) begin
          entry.slot[s] = '0;
        end
      end
    end else begin
      if (blk_len_t'(slot_new.pos) >= base.len) begin
        entry.len = blk_len_t'(BlockParcels);
      end
      if (base.slot[0].valid && base.slot[0].pos == slot_new.pos) begin
        entry.slot[0] = slot_new;
        keep_new = 1'b1;
      end else if (base.slot[1].valid && base.slot[1].pos == slot_new.pos) begin
        entry.slot[1] = slot_new;
        keep_new = 1'b1;
        result.new_slot = 1'b1;
      end else if (!base.slot[0].valid) begin
        entry.slot[0] = slot_new;
        keep_new = 1'b1;
      end else if (slot_new.pos < base.slot[0].pos) begin
        entry.slot[0] = slot_new;
        entry.slot[1] = base.slot[0];
        keep_new = 1'b1;
        if (base.slot[1].valid) begin
          entry.len = blk_len_t'(base.slot[1].pos);
        end
      end else if (!base.slot[1].valid || slot_new.pos < base.slot[1].pos) begin
        entry.slot[1] = slot_new;
        keep_new = 1'b1;
        result.new_slot = 1'b1;
        if (base.slot[1].valid) begin
          entry.len = blk_len_t'(base.slot[1].pos);
        end
      end else begin
        entry.len = blk_len_t'(slot_new.pos);
      end
    end

    // A far new branch takes its region entry even when it is the dropped third slot
    result.entry = entry;
    result.new_far = !straddle && slot_new.far_target;
    result.new_kept = keep_new;
    return result;
  endfunction

  // Bimodal merge, slot 0 before slot 1 because they share a hysteresis bit
  function automatic bim_write_t bim_merge(queue_entry_t upd, queue_idx_t idx, bim_pred_row_t pred,
                                           bim_hyst_row_t hyst);
    bim_write_t                  result;
    logic       [BimIdxBits-1:0] index;
    logic       [           1:0] counter;
    result = '0;
    result.idx = idx;
    result.pred = pred;
    result.hyst = hyst;
    for (int s = 0; s < 2; s++) begin
      index = {bim_block_of(upd.start), 1'(s)};
      result.row = index[BimIdxBits-1:BimPredSelBits];
      if (upd.cond_valid[s]) begin
        counter = {
          result.pred[index[BimPredSelBits-1:0]],
          result.hyst[index[BimPredSelBits-1:BimPredSelBits-BimHystSelBits]]
        };
        if (upd.cond_taken[s] && counter != 2'd3) begin
          counter = counter + 2'd1;
        end else if (!upd.cond_taken[s] && counter != 2'd0) begin
          counter = counter - 2'd1;
        end
        result.pred[index[BimPredSelBits-1:0]] = counter[1];
        result.hyst[index[BimPredSelBits-1:BimPredSelBits-BimHystSelBits]] = counter[0];
      end
    end
    return result;
  endfunction

  function automatic sram_row_t bim_row_of(pc_t start);
    logic [BimIdxBits-1:0] index;
    index = {bim_block_of(start), 1'b0};
    return index[BimIdxBits-1:BimPredSelBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue storage and occupancy
  queue_entry_t queue_q[QueueDepth];
  queue_idx_t head_q;
  queue_count_t count_q;
  queue_mask_t live;

  // Per-entry work left, and reads issued for it
  queue_mask_t btb_pend_q;
  queue_mask_t btb_read_q;
  queue_mask_t bim_pend_q;
  queue_mask_t bim_read_q;

  // Arrivals
  logic commit_need_btb;
  logic commit_need_bim;
  logic commit_want;
  logic commit_push;
  logic decode_push;
  queue_idx_t commit_slot;
  queue_idx_t decode_slot;
  queue_entry_t commit_entry;
  queue_entry_t decode_entry;
  queue_mask_t push_btb;
  queue_mask_t push_bim;
  queue_count_t count_pushed;

  // BTB engine
  logic btb_kill;
  queue_count_t btb_cand_offset;
  logic btb_cand_valid;
  queue_idx_t btb_cand_idx;
  btb_set_t btb_cand_set;
  logic btb_hazard;
  logic btb_rd_req;
  logic btb_wr_req;
  logic btb_rd_gnt;
  logic btb_wr_gnt;
  logic btb_capture;
  logic btb_replay;
  logic btb_wait_q;
  queue_idx_t btb_wait_idx_q;
  btb_set_t btb_wait_set_q;
  logic btb_hold_q;
  logic btb_wr_valid_q;
  btb_write_t btb_wr_q;
  btb_write_t btb_merged;
  queue_mask_t btb_done;

  // Bimodal engine
  logic bim_kill;
  queue_count_t bim_cand_offset;
  logic bim_cand_valid;
  queue_idx_t bim_cand_idx;
  sram_row_t bim_cand_row;
  logic bim_hazard;
  logic bim_rd_req;
  logic bim_wr_req;
  logic bim_rd_gnt;
  logic bim_wr_gnt;
  logic bim_capture;
  logic bim_replay;
  logic bim_wait_q;
  queue_idx_t bim_wait_idx_q;
  sram_row_t bim_wait_row_q;
  logic bim_hold_q;
  logic bim_wr_valid_q;
  bim_write_t bim_wr_q;
  bim_write_t bim_merged;
  queue_mask_t bim_done;

  // Retirement from the head
  queue_mask_t btb_pend_next;
  queue_mask_t bim_pend_next;
  queue_count_t leave_offset;
  queue_count_t leave_count;

  // Mark live queue positions
  always_comb begin
    queue_idx_t distance;
    for (int i = 0; i < QueueDepth; i++) begin
      distance = queue_idx_t'(i) - head_q;
      live[i]  = queue_count_t'(distance) < count_q;
    end
  end

  // Decide which arrivals fit, commit first
  assign commit_need_btb = commit_i.new_valid;
  assign commit_need_bim = |commit_i.cond_valid;
  assign commit_want = commit_valid_i && (commit_need_btb || commit_need_bim);
  assign commit_push = commit_want && count_q < queue_count_t'(QueueDepth);
  assign decode_push = decode_valid_i &&
      count_q + queue_count_t'(commit_push) < queue_count_t'(QueueDepth);
  assign commit_drop_o = commit_want && !commit_push;
  assign decode_drop_o = decode_valid_i && !decode_push;

  assign commit_slot = head_q + queue_idx_t'(count_q);
  assign decode_slot = commit_slot + queue_idx_t'(commit_push);
  assign count_pushed = count_q + queue_count_t'(commit_push) + queue_count_t'(decode_push);

  // Keep only the fields the writes use
  always_comb begin
    commit_entry = '{
        start: commit_i.start,
        ctx: commit_i.ctx,
        cond_valid: commit_i.cond_valid,
        cond_taken: commit_i.cond_taken,
        new_pos: commit_i.new_pos,
        new_kind: commit_i.new_kind,
        new_rvc: commit_i.new_rvc,
        new_target: commit_i.new_target
    };
    decode_entry = '{
        start: decode_i.start,
        ctx: decode_i.ctx,
        cond_valid: 2'b00,
        cond_taken: 2'b00,
        new_pos: decode_i.new_pos,
        new_kind: decode_i.new_kind,
        new_rvc: decode_i.new_rvc,
        new_target: decode_i.new_target
    };
  end

  // Mark the work each arrival brings
  always_comb begin
    push_btb = '0;
    push_bim = '0;
    if (commit_push) begin
      push_btb[commit_slot] = commit_need_btb;
      push_bim[commit_slot] = commit_need_bim;
    end
    if (decode_push) begin
      push_btb[decode_slot] = 1'b1;
    end
  end

  // Store arrivals
  always_ff @(posedge clk_i) begin
    if (commit_push) begin
      queue_q[commit_slot] <= commit_entry;
    end
    if (decode_push) begin
      queue_q[decode_slot] <= decode_entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // BTB engine

  // Skip BTB work while the BTB is off or flushed
  assign btb_kill = discard_i.btb || !enable_i.btb;

  // Pick the oldest entry still to be read
  assign btb_cand_offset = first_from_head(btb_pend_q & ~btb_read_q, head_q);
  assign btb_cand_valid = btb_cand_offset < queue_count_t'(QueueDepth);
  assign btb_cand_idx = head_q + queue_idx_t'(btb_cand_offset);
  assign btb_cand_set = btb_set_of(queue_q[btb_cand_idx].start);

  // Hold back a read of the set being read for the older entry, whose write has not landed.
  // A new read waits for an empty write stage, so the write stage needs no compare.
  assign btb_hazard = btb_wait_q && btb_wait_set_q == btb_cand_set;

  // Choose the port request, a read once shown is held until granted
  assign btb_rd_req = !btb_kill && btb_cand_valid &&
      (btb_hold_q || (!btb_wr_valid_q && !btb_hazard));
  assign btb_wr_req = !btb_kill && btb_wr_valid_q && !btb_rd_req;
  assign btb_rd_gnt = btb_rd_req && btb_rsp_i.gnt;
  assign btb_wr_gnt = btb_wr_req && btb_rsp_i.gnt;

  // Take the row when the write stage is free, else read it again later
  assign btb_merged = btb_merge(
      queue_q[btb_wait_idx_q], btb_wait_idx_q, btb_rsp_i.rdata, btb_rsp_i.rvalid
  );
  assign btb_capture = !btb_kill && btb_wait_q && btb_rsp_i.rdata_valid &&
      (!btb_wr_valid_q || btb_wr_gnt);
  assign btb_replay = !btb_kill && btb_wait_q && !btb_capture;

  // Drive the BTB port
  always_comb begin
    btb_req_o = '0;
    if (btb_rd_req) begin
      btb_req_o.valid = 1'b1;
      btb_req_o.set   = btb_cand_set;
    end else if (btb_wr_req) begin
      btb_req_o.valid = 1'b1;
      btb_req_o.write = 1'b1;
      btb_req_o.set   = btb_wr_q.set;
      btb_req_o.alloc = btb_wr_q.alloc;
      btb_req_o.way   = btb_wr_q.way;
      btb_req_o.entry = btb_wr_q.entry;
      if (btb_wr_q.new_far && btb_wr_q.new_kept) begin
        btb_req_o.entry.slot[btb_wr_q.new_slot].region = region_idx_i;
      end
      if (btb_wr_q.new_far) begin
        btb_req_o.region_write = !region_hit_i;
        btb_req_o.region_idx   = region_idx_i;
        btb_req_o.region_entry = '{upper: btb_wr_q.upper, ctx: btb_wr_q.entry.ctx};
      end
    end
  end

  // Look up the region of the write stage
  assign region_upper_o = btb_wr_q.upper;
  assign region_ctx_o   = btb_wr_q.entry.ctx;

  always_comb begin
    btb_done = '0;
    if (btb_wr_gnt) begin
      btb_done[btb_wr_q.idx] = 1'b1;
    end
  end

  assign btb_pend_next = btb_kill ? '0 : (btb_pend_q & ~btb_done) | push_btb;

  // Advance the BTB engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      btb_pend_q <= '0;
      btb_read_q <= '0;
      btb_wait_q <= 1'b0;
      btb_wait_idx_q <= '0;
      btb_wait_set_q <= '0;
      btb_hold_q <= 1'b0;
      btb_wr_valid_q <= 1'b0;
      btb_wr_q <= '0;
    end else begin
      btb_pend_q <= btb_pend_next;
      if (btb_kill) begin
        btb_read_q <= '0;
      end else begin
        btb_read_q <= btb_read_q & ~btb_done & ~push_btb;
        if (btb_rd_gnt) begin
          btb_read_q[btb_cand_idx] <= 1'b1;
        end
        if (btb_replay) begin
          btb_read_q[btb_wait_idx_q] <= 1'b0;
        end
      end
      btb_wait_q <= btb_rd_gnt;
      if (btb_rd_gnt) begin
        btb_wait_idx_q <= btb_cand_idx;
        btb_wait_set_q <= btb_cand_set;
      end
      btb_hold_q <= btb_rd_req && !btb_rsp_i.gnt;
      btb_wr_valid_q <= btb_capture || (btb_wr_valid_q && !btb_wr_gnt && !btb_kill);
      if (btb_capture) begin
        btb_wr_q <= btb_merged;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bimodal engine

  // Skip bimodal work while the direction predictor is off or flushed
  assign bim_kill = discard_i.tage || !enable_i.tage;

  // Pick the oldest entry still to be read
  assign bim_cand_offset = first_from_head(bim_pend_q & ~bim_read_q, head_q);
  assign bim_cand_valid = bim_cand_offset < queue_count_t'(QueueDepth);
  assign bim_cand_idx = head_q + queue_idx_t'(bim_cand_offset);
  assign bim_cand_row = bim_row_of(queue_q[bim_cand_idx].start);

  // Hold back a read of the row being read for the older entry, whose write has not landed
  assign bim_hazard = bim_wait_q && bim_wait_row_q == bim_cand_row;

  // Choose the port request, a read once shown is held until granted
  assign bim_rd_req = !bim_kill && bim_cand_valid &&
      (bim_hold_q || (!bim_wr_valid_q && !bim_hazard));
  assign bim_wr_req = !bim_kill && bim_wr_valid_q && !bim_rd_req;
  assign bim_rd_gnt = bim_rd_req && bim_rsp_i.gnt;
  assign bim_wr_gnt = bim_wr_req && bim_rsp_i.gnt;

  // Take the row when the write stage is free, else read it again later
  assign bim_merged = bim_merge(
      queue_q[bim_wait_idx_q], bim_wait_idx_q, bim_rsp_i.pred, bim_rsp_i.hyst
  );
  assign bim_capture = !bim_kill && bim_wait_q && bim_rsp_i.rdata_valid &&
      (!bim_wr_valid_q || bim_wr_gnt);
  assign bim_replay = !bim_kill && bim_wait_q && !bim_capture;

  // Drive the bimodal port
  always_comb begin
    bim_req_o = '0;
    if (bim_rd_req) begin
      bim_req_o.valid = 1'b1;
      bim_req_o.row   = bim_cand_row;
    end else if (bim_wr_req) begin
      bim_req_o.valid = 1'b1;
      bim_req_o.write = 1'b1;
      bim_req_o.row   = bim_wr_q.row;
      bim_req_o.pred  = bim_wr_q.pred;
      bim_req_o.hyst  = bim_wr_q.hyst;
    end
  end

  always_comb begin
    bim_done = '0;
    if (bim_wr_gnt) begin
      bim_done[bim_wr_q.idx] = 1'b1;
    end
  end

  assign bim_pend_next = bim_kill ? '0 : (bim_pend_q & ~bim_done) | push_bim;

  // Advance the bimodal engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bim_pend_q <= '0;
      bim_read_q <= '0;
      bim_wait_q <= 1'b0;
      bim_wait_idx_q <= '0;
      bim_wait_row_q <= '0;
      bim_hold_q <= 1'b0;
      bim_wr_valid_q <= 1'b0;
      bim_wr_q <= '0;
    end else begin
      bim_pend_q <= bim_pend_next;
      if (bim_kill) begin
        bim_read_q <= '0;
      end else begin
        bim_read_q <= bim_read_q & ~bim_done & ~push_bim;
        if (bim_rd_gnt) begin
          bim_read_q[bim_cand_idx] <= 1'b1;
        end
        if (bim_replay) begin
          bim_read_q[bim_wait_idx_q] <= 1'b0;
        end
      end
      bim_wait_q <= bim_rd_gnt;
      if (bim_rd_gnt) begin
        bim_wait_idx_q <= bim_cand_idx;
        bim_wait_row_q <= bim_cand_row;
      end
      bim_hold_q <= bim_rd_req && !bim_rsp_i.gnt;
      bim_wr_valid_q <= bim_capture || (bim_wr_valid_q && !bim_wr_gnt && !bim_kill);
      if (bim_capture) begin
        bim_wr_q <= bim_merged;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Retirement

  // Retire every leading entry whose writes are done by the end of this cycle
  assign leave_offset = first_from_head(btb_pend_next | bim_pend_next, head_q);
  assign leave_count  = leave_offset < count_pushed ? leave_offset : count_pushed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + queue_idx_t'(leave_count);
      count_q <= count_pushed - leave_count;
    end
  end

  // Report status
  assign empty_o = count_q == '0;

  always_comb begin
    ctx_in_use_o = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (live[i]) begin
        ctx_in_use_o[queue_q[i].ctx] = 1'b1;
      end
    end
  end

  // Prediction metadata, slot copies and the taken bit are not needed by the merge
  logic unused_update_fields;
  assign unused_update_fields = ^{
    commit_i.src,
    commit_i.slot,
    commit_i.new_taken,
    commit_i.meta,
    decode_i.src,
    decode_i.slot,
    decode_i.cond_valid,
    decode_i.cond_taken,
    decode_i.new_valid,
    decode_i.new_taken,
    decode_i.meta,
    enable_i.ubtb,
    enable_i.sc,
    enable_i.loop,
    enable_i.ittage,
    enable_i.ras,
    enable_i.lpbuf,
    enable_i.filter,
    enable_i.waypred,
    discard_i.ubtb,
    discard_i.sc,
    discard_i.loop,
    discard_i.ittage,
    discard_i.ras,
    discard_i.lpbuf
  };

  // ---------------------------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= queue_count_t'(QueueDepth));

  PendingOnlyLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((btb_pend_q | bim_pend_q) & ~live) == '0);

  CommitDropOnlyFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_drop_o |-> count_q == queue_count_t'(QueueDepth));

  DecodeDropOnlyFull_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decode_drop_o |-> count_q + queue_count_t'(commit_push) ==
                   queue_count_t'(QueueDepth));

  DecodeCarriesBranch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_valid_i |-> decode_i.new_valid);

  BtbRowArrives_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btb_wait_q |-> btb_rsp_i.rdata_valid);

  BimRowArrives_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bim_wait_q |-> bim_rsp_i.rdata_valid);

  BtbWaitPending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_wait_q && !btb_kill |-> btb_pend_q[btb_wait_idx_q]);

  BimWaitPending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_wait_q && !bim_kill |-> bim_pend_q[bim_wait_idx_q]);

  BtbWritePending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_wr_valid_q |-> btb_pend_q[btb_wr_q.idx]);

  BimWritePending_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_wr_valid_q |-> bim_pend_q[bim_wr_q.idx]);

  BtbRequestHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   btb_req_o.valid && !btb_rsp_i.gnt ##1 !btb_kill |->
                   btb_req_o.valid && btb_req_o.write == $past(
      btb_req_o.write
  ) && btb_req_o.set == $past(
      btb_req_o.set
  ) && btb_req_o.alloc == $past(
      btb_req_o.alloc
  ) && btb_req_o.way == $past(
      btb_req_o.way
  ));

  BimRequestHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bim_req_o.valid && !bim_rsp_i.gnt ##1 !bim_kill |->
                   bim_req_o.valid && $stable(
      bim_req_o
  ));
`endif

endmodule
