// BTB training writes

module ol_update_btb
  import ol_pkg::*;
#(
    parameter type btb_req_t = ol_btb_upd_req_t,
    parameter type btb_rsp_t = ol_btb_upd_rsp_t,
    parameter int unsigned Depth = UpdateQueue,
    localparam int unsigned IdxBits = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic kill_i,
    input logic drop_i,
    input logic waypred_i,

    // Arrivals, commit first
    input logic       [1:0]              push_valid_i,
    input logic       [1:0][IdxBits-1:0] push_idx_i,
    input ol_update_t [1:0]              push_upd_i,

    // BTB training port and region lookup
    output btb_req_t    req_o,
    input  btb_rsp_t    rsp_i,
    output upper_t      region_upper_o,
    output ctx_id_t     region_ctx_o,
    input  logic        region_hit_i,
    input  region_idx_t region_idx_i,

    // Completion
    output logic               done_o,
    output logic [IdxBits-1:0] done_idx_o,
    output logic               hold_o,
    output logic               empty_o
);

  // Fields of an update that the merge uses
  typedef struct packed {
    pc_t      start;
    ctx_id_t  ctx;
    parcel_t  new_pos;
    br_kind_t new_kind;
    logic     new_rvc;
    pc_t      new_target;
  } work_t;

  // Ways of one set with their valid bits
  typedef struct packed {
    btb_entry_t [BtbWays-1:0] entry;
    logic [BtbWays-1:0]       valid;
  } data_t;

  // Merged set, ready for the port
  typedef struct packed {
    logic       alloc;
    btb_way_t   way;
    btb_entry_t entry;
    logic       new_far;
    logic       new_kept;
    logic       new_slot;
    upper_t     upper;
  } write_t;

  // The offset bits of the address are not part of its region
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic upper_t upper_of(pc_t pc);
    return pc[VaddrBits-1:OffsetBits+1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge one update into the set
  function automatic write_t btb_merge(work_t upd, data_t data);
    write_t                   result;
    logic       [BtbWays-1:0] match;
    btb_entry_t               base;
    btb_entry_t               entry;
    btb_slot_t                slot_new;
    logic                     straddle;
    logic                     keep_new;

    result = '0;
    result.upper = upper_of(upd.new_target);

    // Find the lowest way holding this block and context
    for (int w = 0; w < BtbWays; w++) begin
      match[w] = data.valid[w] && data.entry[w].tag == btb_tag_of(upd.start) &&
          data.entry[w].ctx == upd.ctx;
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
      base = data.entry[result.way];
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

  logic [1:0] push_valid;
  logic [1:0][IdxBits-1:0] push_idx;
  btb_set_t [1:0] push_row;
  work_t [1:0] push_work;
  work_t head_work;
  data_t head_data;
  data_t rdata;
  write_t merged;
  logic req_valid;
  logic req_write;
  btb_set_t req_row;
  logic unused_idle;
  logic unused_head_idle;
  logic unused_silent;
  logic port_hold;
  logic hold_again_q;

  // Keep the fields the merge uses, and move a lone decode update to the first place
  always_comb begin
    work_t [1:0] work;
    for (int p = 0; p < 2; p++) begin
      work[p] = '{
          start: push_upd_i[p].start,
          ctx: push_upd_i[p].ctx,
          new_pos: push_upd_i[p].new_pos,
          new_kind: push_upd_i[p].new_kind,
          new_rvc: push_upd_i[p].new_rvc,
          new_target: push_upd_i[p].new_target
      };
    end
    push_valid = {&push_valid_i, |push_valid_i};
    push_work  = {work[1], push_valid_i[0] ? work[0] : work[1]};
    push_idx   = {push_idx_i[1], push_valid_i[0] ? push_idx_i[0] : push_idx_i[1]};
    for (int p = 0; p < 2; p++) begin
      push_row[p] = btb_set_of(push_work[p].start);
    end
  end

  assign rdata = '{entry: rsp_i.rdata, valid: rsp_i.rvalid};

  // Run the port. A BTB write is never silent, and it drops the other copies of its set
  // because an allocation picks its way inside the BTB.
  ol_update_port #(
      .Depth         (Depth),
      .row_t         (btb_set_t),
      .data_t        (data_t),
      .work_t        (work_t),
      .PatchOnWrite  (1'b0),
      .SuppressSilent(1'b0),
      .Pushes        (2)
  ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .drop_i       (drop_i),
      .push_valid_i (push_valid),
      .push_idx_i   (push_idx),
      .push_row_i   (push_row),
      .push_work_i  (push_work),
      .idle_valid_i (1'b0),
      .idle_row_i   ('0),
      .idle_done_o  (unused_idle),
      .head_work_o  (head_work),
      .head_data_o  (head_data),
      .head_idle_o  (unused_head_idle),
      .merged_i     (head_data),
      .req_valid_o  (req_valid),
      .req_write_o  (req_write),
      .req_row_o    (req_row),
      .gnt_i        (rsp_i.gnt),
      .rdata_valid_i(rsp_i.rdata_valid),
      .rdata_row_i  (rsp_i.rdata_set),
      .rdata_i      (rdata),
      .done_o       (done_o),
      .done_idx_o   (done_idx_o),
      .silent_o     (unused_silent),
      .hold_o       (port_hold),
      .empty_o      (empty_o)
  );

  // Stretch the starvation hold to two cycles under way prediction
  // A block fired just before the hold may make its second read, or reserve its half for one, in
  // the first hold cycle, so only the second cycle is sure to leave the BTB macros free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_again_q <= 1'b0;
    end else begin
      hold_again_q <= port_hold && waypred_i;
    end
  end

  assign hold_o = port_hold || hold_again_q;

  // Merge the head update
  assign merged = btb_merge(head_work, head_data);

  // Drive the BTB port
  always_comb begin
    req_o = '0;
    req_o.valid = req_valid;
    req_o.write = req_write;
    req_o.set = req_row;
    if (req_write) begin
      req_o.alloc = merged.alloc;
      req_o.way   = merged.way;
      req_o.entry = merged.entry;
      if (merged.new_far && merged.new_kept) begin
        req_o.entry.slot[merged.new_slot].region = region_idx_i;
      end
      if (merged.new_far) begin
        req_o.region_write = !region_hit_i;
        req_o.region_idx   = region_idx_i;
        req_o.region_entry = '{upper: merged.upper, ctx: merged.entry.ctx};
      end
    end
  end

  // The port's background rewrite and silent report are not used by the BTB
  logic unused_port;
  assign unused_port = ^{unused_idle, unused_head_idle, unused_silent};

  // Look up the region of the head's new branch
  assign region_upper_o = merged.upper;
  assign region_ctx_o = merged.entry.ctx;

endmodule
