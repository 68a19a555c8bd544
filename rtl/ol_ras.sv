// Return stack

module ol_ras
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type redirect_t = ol_redirect_t
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,

    // Controls
    input logic    enable_i,
    input logic    clear_i,
    input ctx_id_t ctx_i,

    // Reclaimed context ID
    input logic    reclaim_i,
    input ctx_id_t reclaim_ctx_i,

    // Speculative top, and its stored value and context ID straight from the registers
    output pc_t      top_o,
    output ras_ptr_t top_ptr_o,
    output pc_t      top_value_o,
    output ctx_id_t  top_ctx_o,

    // Speculative values one and two below the top
    output pc_t below_o,
    output pc_t deep_o,

    // S3 operation
    input logic    s3_valid_i,
    input ftq_id_t s3_id_i,
    input ras_op_t s3_op_i,
    input pc_t     s3_push_i,

    // Restore
    // The redirects and the S4 request come straight from their sources, ahead of the FTQ's flush
    // select, and the flush broadcast gives only the address a redirected call pushes. An S3
    // override changes nothing here that its S3 operation does not.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      backend_valid_i,
    input  redirect_t backend_redir_i,
    input  logic      decode_valid_i,
    input  redirect_t decode_redir_i,
    input  ol_flush_t ovr_s4_i,
    input  ol_flush_t flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output pc_t       restore_pc_o,

    // Commit
    input logic    retire_valid_i,
    input ftq_id_t retire_id_i
);

  // Gate the clock
  // The clock runs in the cycle of an access and the two cycles after it, and ol_ctl adds the
  // reset, drain, clear and sweep cycles. A flush counts from the unit's own decode of the
  // redirects, as an S3 override changes nothing here that its S3 operation does not.
  logic access;
  logic access_q;
  logic access_prev_q;
  logic clk_gated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      access_prev_q <= 1'b0;
    end else begin
      access_q <= access;
      access_prev_q <= access_q;
    end
  end

  ol_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i || access || access_q || access_prev_q),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  localparam int unsigned Entries = Cfg.ras_entries;
  localparam int unsigned Records = Cfg.ftq_entries;

  // Stack value with the context that pushed it
  typedef struct packed {
    pc_t     value;
    ctx_id_t ctx;
  } ras_entry_t;

  // Return-stack record of one block
  typedef struct packed {
    logic       valid;
    logic       wrap;
    ras_ptr_t   ptr;
    logic       pushes;
    ras_ptr_t   pos;
    ras_entry_t entry;
  } ras_record_t;

  // Top pointer with the values at the top and the three positions below it
  typedef struct packed {
    ras_ptr_t   ptr;
    ras_entry_t top;
    ras_entry_t below;
    ras_entry_t deep;
    ras_entry_t deeper;
  } ras_view_t;

  // Speculative state kept in registers
  typedef struct packed {
    ras_ptr_t   ptr;
    ras_entry_t top;
    ras_entry_t below;
    ras_entry_t deep;
  } ras_top_t;

  typedef ras_record_t [Records-1:0] record_array_t;
  typedef ras_entry_t [Entries-1:0] stack_array_t;

  // Build the record of a block from its pointer before the operation
  function automatic ras_record_t make_record(logic wrap, ras_ptr_t ptr, ras_op_t op,
                                              ras_entry_t entry);
    ras_record_t record;
    record.valid = 1'b1;
    record.wrap = wrap;
    record.ptr = ptr;
    record.pushes = op == RAS_PUSH || op == RAS_POPPUSH;
    record.pos = op == RAS_PUSH ? ptr + ras_ptr_t'(1) : ptr;
    record.entry = entry;
    return record;
  endfunction

  // Apply one operation to a view
  function automatic ras_top_t apply_op(ras_op_t op, ras_entry_t pushed, ras_view_t base);
    ras_top_t next;
    next = '{ptr: base.ptr, top: base.top, below: base.below, deep: base.deep};
    case (op)
      RAS_PUSH: begin
        next.ptr   = base.ptr + ras_ptr_t'(1);
        next.top   = pushed;
        next.below = base.top;
        next.deep  = base.below;
      end
      RAS_POP: begin
        next.ptr   = base.ptr - ras_ptr_t'(1);
        next.top   = base.below;
        next.below = base.deep;
        next.deep  = base.deeper;
      end
      RAS_POPPUSH: begin
        next.top = pushed;
      end
      default: begin
      end
    endcase
    return next;
  endfunction

  // Find the value at a position: the youngest record older than the anchor that pushed there,
  // else the committed value. Records are searched downwards from the anchor, wrapping once.
  function automatic ras_entry_t lookup(record_array_t records, logic [Records-1:0] live,
                                        stack_array_t committed, ras_ptr_t pos, ftq_idx_t anchor,
                                        logic skip_anchor);
    logic [Records-1:0] hit;
    logic [Records-1:0] select;
    logic [Records-1:0] pick;
    logic [Records-1:0] above;
    ras_entry_t found;
    for (int i = 0; i < Records; i++) begin
      hit[i] = records[i].valid && live[i] && records[i].pushes && records[i].pos == pos &&
          !(skip_anchor && ftq_idx_t'(i) == anchor);
    end
    for (int i = 0; i < Records; i++) begin
      select[i] = hit[i] && (ftq_idx_t'(i) < anchor);
    end
    if (select == '0) begin
      select = hit;
    end
    // Keep the highest selected record, with the bits above each one found in log steps
    above = select;
    for (int span = 1; span < Records; span = span * 2) begin
      above = above | (above >> span);
    end
    pick  = select & ~(above >> 1);
    found = '0;
    for (int i = 0; i < Records; i++) begin
      found = found | (pick[i] ? records[i].entry : '0);
    end
    return hit == '0 ? committed[pos] : found;
  endfunction

  // Tell whether block a is b or one of the 31 blocks after it
  // The anchor can be a full queue ahead of the oldest block, so older means 1 to 32 behind.
  function automatic logic at_or_after(ftq_id_t a, ftq_id_t b);
    ftq_id_t distance;
    distance = a - b;
    return !distance[FtqIdxBits];
  endfunction

  // Tell whether a redirect removes its whole block
  // Each function reads only the fields it needs from the redirect.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic redirect_whole(redirect_t redir);
    return redir.cut_before && redir.off == '0;
  endfunction

  // Find the return-stack operation of the redirected instruction
  function automatic ras_op_t redirect_op(redirect_t redir);
    ras_op_t op;
    op = RAS_NONE;
    if (redir.taken && redir.kind != BR_NONE && !redir.cut_before) begin
      case (redir.kind)
        BR_CALL, BR_ICALL: op = RAS_PUSH;
        BR_RET: op = RAS_POP;
        BR_RETCALL: op = RAS_POPPUSH;
        default: op = RAS_NONE;
      endcase
    end
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Read a value as seen from the current context
  function automatic pc_t visible(ras_entry_t entry, ctx_id_t ctx);
    return entry.ctx == ctx ? entry.value : '0;
  endfunction

  // Zero a value pushed under a reclaimed ID
  function automatic ras_entry_t scrub(ras_entry_t entry, logic valid, ctx_id_t ctx);
    ras_entry_t result;
    result = entry;
    if (valid && entry.ctx == ctx) begin
      result.value = '0;
    end
    return result;
  endfunction

  // State
  record_array_t record_q;
  stack_array_t committed_q;
  ras_ptr_t top_ptr_q;
  ras_entry_t top_q;
  ras_entry_t below_q;
  ras_entry_t deep_q;
  ras_view_t prev_q;
  ftq_id_t anchor_q;

  // Redirect waiting for its restore in the next cycle
  logic pend_q;
  logic cleared_restore_q;
  ftq_idx_t pend_idx_q;
  ras_ptr_t pend_ptr_q;
  ras_op_t pend_op_q;
  ras_entry_t pend_entry_q;

  // Retire delayed by a redirect of the same block
  logic defer_q;
  ftq_idx_t defer_idx_q;

  // Flush decode
  // A back-end redirect outranks every other source, a decode redirect the S4 override.
  logic flush_valid;
  logic flush_backend;
  logic flush_decode;
  logic flush_s4;
  ftq_id_t flush_id;
  logic flush_whole;
  ras_op_t flush_op;
  pc_t flush_push;
  ftq_idx_t flush_idx;
  logic [Records-1:0] younger;

  assign flush_backend = backend_valid_i;
  assign flush_decode = decode_valid_i && !backend_valid_i;
  assign flush_s4 = ovr_s4_i.valid && !backend_valid_i && !decode_valid_i;
  assign flush_valid = flush_backend || flush_decode || flush_s4;

  assign access = s3_valid_i || flush_valid || retire_valid_i || reclaim_i;

  always_comb begin
    if (flush_backend) begin
      flush_id    = backend_redir_i.id;
      flush_whole = redirect_whole(backend_redir_i);
      flush_op    = redirect_op(backend_redir_i);
      flush_push  = flush_i.ras_push;
    end else if (flush_decode) begin
      flush_id    = decode_redir_i.id;
      flush_whole = redirect_whole(decode_redir_i);
      flush_op    = redirect_op(decode_redir_i);
      flush_push  = flush_i.ras_push;
    end else begin
      flush_id    = ovr_s4_i.id;
      flush_whole = 1'b0;
      flush_op    = ovr_s4_i.ras_op;
      flush_push  = ovr_s4_i.ras_push;
    end
    if (!enable_i || flush_whole) begin
      flush_op = RAS_NONE;
    end
  end

  assign flush_idx = flush_id[FtqIdxBits-1:0];

  // Blocks from the anchor on passed S3 without an operation and have no record yet
  logic flush_recorded;
  ras_entry_t flush_entry;

  assign flush_recorded = !at_or_after(flush_id, anchor_q);

  // A flushed block keeps the context of its S3
  assign flush_entry = '{
          value: flush_push,
          ctx: flush_recorded ? record_q[flush_idx].entry.ctx : ctx_i
      };

  // Form the back-end restore from the registered redirect alone
  // These terms feed the stack searches, so they take nothing from the flush select.
  ftq_idx_t backend_idx;
  logic backend_recorded;
  logic backend_whole;
  ras_ptr_t backend_ptr;
  ras_op_t backend_op;
  ras_entry_t backend_entry;
  logic [Records-1:0] backend_younger;

  assign backend_idx = backend_redir_i.id[FtqIdxBits-1:0];
  assign backend_recorded = !at_or_after(backend_redir_i.id, anchor_q);
  assign backend_ptr = backend_recorded ? record_q[backend_idx].ptr : top_ptr_q;
  assign backend_whole = redirect_whole(backend_redir_i);
  assign backend_op = enable_i && !backend_whole ? redirect_op(backend_redir_i) : RAS_NONE;
  assign backend_entry = '{
          value: flush_i.ras_push,
          ctx: backend_recorded ? record_q[backend_idx].entry.ctx : ctx_i
      };

  // Form the decode redirect's pointer and removed records from the registered redirect alone
  ftq_idx_t decode_idx;
  logic decode_recorded;
  ras_ptr_t decode_ptr;
  logic [Records-1:0] decode_younger;

  assign decode_idx = decode_redir_i.id[FtqIdxBits-1:0];
  assign decode_recorded = !at_or_after(decode_redir_i.id, anchor_q);
  assign decode_ptr = decode_recorded ? record_q[decode_idx].ptr : top_ptr_q;

  // Restore a back-end redirect in its flush cycle and a decode redirect in the cycle after
  logic restore_valid;
  ftq_idx_t restore_idx;
  ras_ptr_t restore_ptr;
  ras_op_t restore_op;
  ras_entry_t restore_entry;

  assign restore_valid = flush_backend || pend_q;
  assign restore_idx = flush_backend ? backend_idx : pend_idx_q;
  assign restore_ptr = flush_backend ? backend_ptr : pend_ptr_q;
  assign restore_op = flush_backend ? backend_op : pend_op_q;
  assign restore_entry = flush_backend ? backend_entry : pend_entry_q;

  // Start a restoring pop one position down
  // A pop then restores the three values below the redirected block's pointer, and only three
  // searches are needed for any operation.
  logic restore_pop;
  ras_ptr_t restore_base;
  ras_op_t restore_rest_op;

  assign restore_pop = restore_op == RAS_POP;
  assign restore_base = restore_ptr - ras_ptr_t'(restore_pop);
  assign restore_rest_op = restore_pop ? RAS_NONE : restore_op;

  // Search for the value three below the top
  // A pop takes its new value two below the top from here. A redirect restore borrows this search
  // for the value two below its base, because no block is in S3 in that cycle. The records that a
  // back-end flush of this cycle removes are still valid, so they are masked. A decode flush
  // removed its younger records a cycle before its restore, and a search made in a cycle with any
  // other flush is not used.
  ras_ptr_t deeper_pos;
  ftq_idx_t deeper_anchor;
  ras_entry_t deeper_entry;
  logic [Records-1:0] keep;

  assign keep = flush_backend ? ~backend_younger : '1;
  assign deeper_pos = restore_valid ? restore_base - ras_ptr_t'(2) : top_ptr_q - ras_ptr_t'(3);
  assign deeper_anchor = restore_valid ? restore_idx : anchor_q[FtqIdxBits-1:0];
  assign deeper_entry = lookup(
      record_q, keep, committed_q, deeper_pos, deeper_anchor, restore_valid
  );

  // Current view
  ras_view_t cur_view;

  assign cur_view = '{
          ptr: top_ptr_q,
          top: top_q,
          below: below_q,
          deep: deep_q,
          deeper: deeper_entry
      };

  // Form the view before a redirected block, or after it pops
  ras_view_t redirect_view;
  ras_ptr_t  restore_below;

  assign restore_below = restore_base - ras_ptr_t'(1);

  assign redirect_view = '{
          ptr: restore_base,
          top: lookup(record_q, keep, committed_q, restore_base, restore_idx, 1'b1),
          below: lookup(record_q, keep, committed_q, restore_below, restore_idx, 1'b1),
          deep: deeper_entry,
          deeper: '0
      };

  // Record rewritten by a flush
  // The S4 block applied its operation last cycle, from the view kept in prev_q.
  ras_record_t flush_record;
  ras_ptr_t flush_ptr;

  always_comb begin
    if (flush_s4) begin
      flush_ptr = prev_q.ptr;
    end else if (flush_recorded) begin
      flush_ptr = record_q[flush_idx].ptr;
    end else begin
      flush_ptr = top_ptr_q;
    end
    flush_record = make_record(flush_id[FtqIdxBits], flush_ptr, flush_op, flush_entry);
    flush_record.valid = !flush_whole;
  end

  // Decide the retire of this cycle
  // The S4 request is left out, because an S4 block is not yet final and so never retires. That
  // keeps the override decision off the retire and the committed stack.
  logic retire_same;
  logic retire_fire;
  ftq_idx_t retire_idx;

  assign retire_same = (flush_backend && retire_id_i == backend_redir_i.id) ||
      (flush_decode && retire_id_i == decode_redir_i.id);
  assign retire_fire = defer_q || (retire_valid_i && !retire_same);
  assign retire_idx = defer_q ? defer_idx_q : retire_id_i[FtqIdxBits-1:0];

  // Find the blocks younger than the flushed block

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      younger[i] = ftq_id_younger({record_q[i].wrap, ftq_idx_t'(i)}, flush_id);
      backend_younger[i] = ftq_id_younger({record_q[i].wrap, ftq_idx_t'(i)}, backend_redir_i.id);
      decode_younger[i] = ftq_id_younger({record_q[i].wrap, ftq_idx_t'(i)}, decode_redir_i.id);
    end
  end

  // Update the records
  logic s3_fire;
  ras_op_t s3_op;

  assign s3_fire = s3_valid_i && !flush_valid;
  assign s3_op   = enable_i ? s3_op_i : RAS_NONE;

  // Fill in the records of the blocks that passed S3 silently, from the anchor up to the block
  // recorded now. None of them moved the pointer, so the current pointer and context are theirs.
  logic fill_valid;
  ftq_id_t fill_end;
  ftq_id_t fill_span;
  logic [Records-1:0] fill;
  ras_record_t [Records-1:0] fill_record;

  assign fill_valid = flush_valid ? !flush_recorded : s3_fire;
  assign fill_end   = flush_valid ? flush_id : s3_id_i;
  assign fill_span  = fill_end - anchor_q;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      fill[i] = fill_valid && !fill_span[FtqIdxBits] &&
          (ftq_idx_t'(i) - anchor_q[FtqIdxBits-1:0]) < fill_span[FtqIdxBits-1:0];
      fill_record[i] = make_record(
        ftq_idx_t'(i) < fill_end[FtqIdxBits-1:0] ? fill_end[FtqIdxBits] : !fill_end[FtqIdxBits],
        top_ptr_q,
        RAS_NONE,
        '{value: '0, ctx: ctx_i}
      );
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else begin
      // Drop the younger blocks, then write the records of this cycle
      if (flush_valid) begin
        for (int i = 0; i < Records; i++) begin
          if (younger[i]) begin
            record_q[i].valid <= 1'b0;
          end
        end
      end
      for (int i = 0; i < Records; i++) begin
        if (fill[i]) begin
          record_q[i] <= fill_record[i];
        end
      end
      if (s3_fire) begin
        record_q[s3_id_i[FtqIdxBits-1:0]] <=
            make_record(s3_id_i[FtqIdxBits], top_ptr_q, s3_op, '{value: s3_push_i, ctx: ctx_i});
      end
      if (flush_valid) begin
        record_q[flush_idx] <= flush_record;
      end
      if (retire_fire) begin
        record_q[retire_idx].valid <= 1'b0;
      end
      // A clear keeps the pointers of the blocks in flight, so that a later redirect of one of
      // them restores its pointer as usual, and zeroes every value they pushed.
      if (clear_i) begin
        for (int i = 0; i < Records; i++) begin
          record_q[i].entry.value <= '0;
        end
      end
    end
  end

  // Zero the committed values of a reclaimed ID
  stack_array_t committed_scrub;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      committed_scrub[i] = scrub(committed_q[i], reclaim_i, reclaim_ctx_i);
    end
  end

  // Write committed pushes
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else if (clear_i) begin
      committed_q <= '0;
    end else if (retire_fire && record_q[retire_idx].valid && record_q[retire_idx].pushes) begin
      committed_q <= committed_scrub;
      committed_q[record_q[retire_idx].pos] <= record_q[retire_idx].entry;
    end else if (reclaim_i) begin
      committed_q <= committed_scrub;
    end
  end

  // Update the speculative top
  ras_top_t next_view;

  always_comb begin
    next_view = '{ptr: top_ptr_q, top: top_q, below: below_q, deep: deep_q};
    if (restore_valid) begin
      next_view = apply_op(restore_rest_op, restore_entry, redirect_view);
    end else if (flush_s4) begin
      next_view = apply_op(flush_op, flush_entry, prev_q);
    end else if (s3_fire) begin
      next_view = apply_op(s3_op, '{value: s3_push_i, ctx: ctx_i}, cur_view);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      top_ptr_q <= '0;
      top_q     <= '0;
      below_q   <= '0;
      deep_q    <= '0;
      prev_q    <= '0;
    end else if (clear_i) begin
      top_ptr_q <= '0;
      top_q     <= '0;
      below_q   <= '0;
      deep_q    <= '0;
      prev_q    <= '{ptr: top_ptr_q, default: '0};
    end else begin
      top_ptr_q <= next_view.ptr;
      top_q     <= scrub(next_view.top, reclaim_i, reclaim_ctx_i);
      below_q   <= scrub(next_view.below, reclaim_i, reclaim_ctx_i);
      deep_q    <= scrub(next_view.deep, reclaim_i, reclaim_ctx_i);
      prev_q    <= cur_view;
    end
  end

  // Track the block after the youngest record, and after the youngest retired block
  ftq_id_t anchor_next;

  always_comb begin
    anchor_next = anchor_q;
    if (flush_valid) begin
      anchor_next = flush_whole ? flush_id : flush_id + ftq_id_t'(1);
    end else if (s3_fire) begin
      anchor_next = s3_id_i + ftq_id_t'(1);
    end
    if (retire_valid_i && at_or_after(retire_id_i, anchor_next)) begin
      anchor_next = retire_id_i + ftq_id_t'(1);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= '0;
    end else begin
      anchor_q <= anchor_next;
    end
  end

  // Hold a redirect for its restore
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q            <= 1'b0;
      cleared_restore_q <= 1'b0;
      pend_idx_q        <= '0;
      pend_ptr_q        <= '0;
      pend_op_q         <= RAS_NONE;
      pend_entry_q      <= '0;
    end else begin
      pend_q <= flush_decode && !clear_i;
      cleared_restore_q <= flush_decode && clear_i;
      if (flush_decode) begin
        pend_idx_q   <= flush_idx;
        pend_ptr_q   <= flush_ptr;
        pend_op_q    <= flush_op;
        pend_entry_q <= flush_entry;
      end
    end
  end

  // Delay a retire that meets a redirect of its own block
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_q     <= 1'b0;
      defer_idx_q <= '0;
    end else begin
      defer_q     <= retire_valid_i && retire_same && !flush_whole;
      defer_idx_q <= retire_id_i[FtqIdxBits-1:0];
    end
  end

  // Find the value a decode redirect pops, in its flush cycle
  // The search runs on the records and committed stack of the flush cycle, with the records that
  // the redirect removes masked and a reclaim applied, which gives what the stack holds in the
  // next cycle. A retiring record is still found, and it holds what its commit writes. Loading it
  // here puts a register behind the restore address that ol_pred takes in the next cycle. It is
  // reset so that the restore address is known from reset on, as the search's result was.
  ras_entry_t pend_top_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_top_q <= '0;
    end else if (decode_valid_i) begin
      pend_top_q <=
          lookup(record_q, ~decode_younger, committed_scrub, decode_ptr, decode_idx, 1'b1);
    end
  end

  // Outputs
  assign top_o = visible(top_q, ctx_i);
  assign top_ptr_o = top_ptr_q;
  assign top_value_o = top_q.value;
  assign top_ctx_o = top_q.ctx;
  assign below_o = visible(below_q, ctx_i);
  assign deep_o = visible(deep_q, ctx_i);
  // The value popped by a decode redirect, read in the cycle after it
  // A redirect in the clear cycle finds the stack already cleared.
  assign restore_pc_o = cleared_restore_q ? '0 : visible(pend_top_q, ctx_i);

  // Check parameters
  if (Entries != RasEntries || Records != FtqEntries) begin : gen_size_check
    $error("ol_ras needs the package stack and FTQ sizes");
  end

`ifndef SYNTHESIS
  // Assertions
  logic flush_redirect;

  assign flush_redirect = flush_backend || flush_decode;

  // The sources taken here are the ones the flush broadcast carries
  FlushSourceMatches_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_i.valid == (flush_valid || flush_i.src == SRC_S3) &&
                   (!flush_backend || flush_i.src == SRC_BACKEND) &&
                   (!flush_decode || flush_i.src == SRC_DECODE) &&
                   (!flush_s4 || flush_i.src == SRC_S4));
  FlushFieldsMatch_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_valid |-> flush_i.id == flush_id && flush_i.whole == flush_whole &&
                   (flush_whole || !enable_i || flush_i.ras_op == flush_op) &&
                   flush_i.ras_push == flush_push);
  // A block that passes S3 unseen must have no operation
  S3OverrideIsS3Operation_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_i.valid && flush_i.src == SRC_S3 |->
                   s3_valid_i ? s3_id_i == flush_i.id && s3_op_i == flush_i.ras_op &&
                   s3_push_i == flush_i.ras_push : flush_i.ras_op == RAS_NONE);
  NoS3InRestore_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) s3_valid_i |-> !pend_q);
  NoOverrideInRestore_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) flush_s4 |-> !pend_q);
  // The early decodes agree with the flush select
  DecodeRestoreMatches_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_decode |-> decode_ptr == flush_ptr && decode_idx == flush_idx);
  RetireSameMatches_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   retire_valid_i |-> retire_same == (flush_valid && retire_id_i == flush_id));
  PendTopMatches_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) pend_q |-> pend_top_q == lookup(
      record_q, '1, committed_q, pend_ptr_q, pend_idx_q, 1'b1
  ));
  // The registered values below the top are those the records give, outside a decode restore
  pc_t below_search;
  pc_t deep_search;

  assign below_search = visible(
      lookup(
          record_q, '1, committed_q, top_ptr_q - ras_ptr_t'(1), anchor_q[FtqIdxBits-1:0], 1'b0
      ),
      ctx_i
  );
  assign deep_search = visible(
      lookup(
          record_q, '1, committed_q, top_ptr_q - ras_ptr_t'(2), anchor_q[FtqIdxBits-1:0], 1'b0
      ),
      ctx_i
  );

  BelowMatchesSearch_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !pend_q |-> below_o == below_search);
  DeepMatchesSearch_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !pend_q |-> deep_o == deep_search);
  NoRetireWhileDeferred_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) defer_q |-> !retire_valid_i);
  RetireMatchesRecord_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   retire_valid_i && record_q[retire_id_i[FtqIdxBits-1:0]].valid
                   |-> record_q[retire_id_i[FtqIdxBits-1:0]].wrap == retire_id_i[FtqIdxBits]);
  RedirectRecorded_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_redirect && flush_recorded |-> record_q[flush_idx].valid &&
                   record_q[flush_idx].wrap == flush_id[FtqIdxBits]);
  RedirectInRestoreRecorded_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_redirect && pend_q |-> flush_recorded);
  S3AfterAnchor_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) s3_fire |-> at_or_after(
      s3_id_i, anchor_q
  ));
  S4RecordMatches_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   flush_s4 && flush_recorded
                   |-> record_q[flush_idx].valid && record_q[flush_idx].ptr == prev_q.ptr);
  S3NotRecorded_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
                   s3_fire |-> !record_q[s3_id_i[FtqIdxBits-1:0]].valid);
  ReclaimWithoutS3_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) reclaim_i |-> !s3_valid_i);
  ReclaimNotCurrent_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) reclaim_i |-> reclaim_ctx_i != ctx_i);
`endif

endmodule
