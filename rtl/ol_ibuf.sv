// Instruction buffer and decode port

module ol_ibuf
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type redirect_t = ol_redirect_t,
    parameter type decode_t = ol_decode_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Flush and the registered back-end redirect behind it
    // Only the valid bit of the flush reaches the logic. The other fields are read by the
    // assertions that check the redirect decode.
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_flush_t flush_i,
    input logic      backend_valid_i,
    input redirect_t backend_redir_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ftq_id_t   head_i,

    // From predecode
    input  logic    [PredecWidth-1:0] in_valid_i,
    output logic                      in_ready_o,
    input  decode_t [PredecWidth-1:0] in_i,
    input  logic    [PredecWidth-1:0] in_replay_i,

    // Decode port
    output logic    [DecodeWidth-1:0] dec_valid_o,
    input  logic                      dec_ready_i,
    output decode_t [DecodeWidth-1:0] dec_o,

    // Counted events
    output logic [2:0] ev_lpbuf_insns_o
);

  localparam int unsigned Entries = Cfg.ibuf_insns;
  localparam int unsigned InLanes = Cfg.predec_width;
  localparam int unsigned OutLanes = Cfg.decode_width;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned CountBits = $clog2(Entries + 1);
  localparam int unsigned InCountBits = $clog2(InLanes + 1);
  localparam int unsigned OutCountBits = $clog2(OutLanes + 1);

  typedef logic [IdxBits-1:0] idx_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [InCountBits-1:0] in_count_t;
  typedef logic [OutCountBits-1:0] out_count_t;

  // Step a buffer index around the ring
  function automatic idx_t ring_add(idx_t base, count_t step);
    logic [CountBits:0] sum;
    sum = {1'b0, count_t'(base)} + {1'b0, step};
    if (sum >= (CountBits + 1)'(Entries)) begin
      sum = sum - (CountBits + 1)'(Entries);
    end
    return idx_t'(sum);
  endfunction

  // Distance from base to index around the ring
  function automatic count_t ring_dist(idx_t index, idx_t base);
    if (index >= base) begin
      return count_t'(index - base);
    end
    return count_t'(Entries) - count_t'(base - index);
  endfunction

  // Clamp an occupancy to the decode lanes
  function automatic out_count_t lane_limit(count_t count);
    return count > count_t'(OutLanes) ? out_count_t'(OutLanes) : out_count_t'(count);
  endfunction

  decode_t entry_q[Entries];
  logic [Entries-1:0] replay_q;
  idx_t head_q;
  count_t count_q;
  out_count_t shown_q;

  in_count_t in_count;
  logic in_space;
  logic in_take;
  logic in_fire;
  logic dec_fire;
  out_count_t pop_count;
  idx_t tail;
  count_t write_lane[Entries];
  blk_len_t backend_cut;
  logic backend_whole;
  logic [Entries-1:0] drop;
  count_t drop_count;
  logic drop_suffix;
  count_t count_flush;
  count_t count_fill;
  out_count_t shown_flush;
  out_count_t shown_fill;
  count_t count_next;
  out_count_t shown_next;

  // Count offered lanes
  always_comb begin
    in_count = '0;
    for (int unsigned k = 0; k < InLanes; k++) begin
      if (in_valid_i[k]) begin
        in_count = in_count_t'(k + 1);
      end
    end
  end

  // Take a full beat only when it fits and no flush is under way
  // The ready output leaves the flush out, and the top masks it, so that the late flush does not
  // pass through this unit on its way to predecode.
  assign in_space = count_q <= count_t'(Entries - InLanes);
  assign in_ready_o = in_space;
  assign in_take = in_space && in_valid_i[0];
  assign in_fire = in_take && !flush_i.valid;

  // Decode port
  always_comb begin
    for (int unsigned k = 0; k < OutLanes; k++) begin
      dec_valid_o[k] = out_count_t'(k) < shown_q;
      dec_o[k] = entry_q[ring_add(head_q, count_t'(k))];
    end
  end
  assign dec_fire = dec_ready_i && dec_valid_o[0];
  assign pop_count = dec_fire ? shown_q : '0;

  // Decode the cut of the registered back-end redirect
  // Only a back-end redirect names instructions that have reached the buffer. Decode redirects
  // and overrides name blocks that predecode still holds. The drop is therefore formed from the
  // registered redirect, and the late flush only picks the prepared occupancy.
  assign backend_cut = backend_redir_i.cut_before ? blk_len_t'(backend_redir_i.off) :
      blk_len_t'(backend_redir_i.off) + insn_parcels(
      backend_redir_i.rvc
  );
  assign backend_whole = backend_redir_i.cut_before && backend_redir_i.off == '0;

  // Mark instructions past the redirect point, a suffix in program order
  always_comb begin
    logic [FtqIdxBits:0] redir_age;
    redir_age  = backend_redir_i.id - head_i;
    drop_count = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [FtqIdxBits:0] age;
      parcel_t off;
      count_t position;
      age = entry_q[e].id - head_i;
      off = entry_q[e].off;
      position = ring_dist(idx_t'(e), head_q);
      drop[e] = backend_valid_i && position >= count_t'(pop_count) && position < count_q &&
          (age > redir_age || (entry_q[e].id == backend_redir_i.id &&
                               (backend_whole || blk_len_t'(off) >= backend_cut)));
      drop_count = drop_count + count_t'(drop[e]);
    end
  end

  // Check that the dropped instructions are the youngest ones
  always_comb begin
    drop_suffix = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      count_t position;
      position = ring_dist(idx_t'(e), head_q);
      if (position >= count_q - drop_count && position < count_q && !drop[e]) begin
        drop_suffix = 1'b0;
      end
    end
  end

  // Prepare the occupancy with and without a flush
  assign count_flush = count_q - count_t'(pop_count) - drop_count;
  assign count_fill  = count_q - count_t'(pop_count) + (in_take ? count_t'(in_count) : '0);

  // Lanes shown to decode change only after a transfer or a flush
  always_comb begin
    out_count_t limit_flush;
    out_count_t limit_fill;
    limit_flush = lane_limit(count_flush);
    limit_fill  = lane_limit(count_fill);
    if (dec_fire || shown_q == '0 || limit_flush < shown_q) begin
      shown_flush = limit_flush;
    end else begin
      shown_flush = shown_q;
    end
    if (dec_fire || shown_q == '0) begin
      shown_fill = limit_fill;
    end else begin
      shown_fill = shown_q;
    end
  end

  // Pick with the flush last
  assign count_next = flush_i.valid ? count_flush : count_fill;
  assign shown_next = flush_i.valid ? shown_flush : shown_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      shown_q <= '0;
    end else begin
      head_q  <= ring_add(head_q, count_t'(pop_count));
      count_q <= count_next;
      shown_q <= shown_next;
    end
  end

  // Write the incoming lanes behind the tail
  // The write ignores the flush. A flush cycle leaves these places outside the occupancy, and
  // a later beat writes them again before they are shown.
  assign tail = ring_add(head_q, count_q);
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      write_lane[e] = ring_dist(idx_t'(e), tail);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (in_take && write_lane[e] < count_t'(in_count)) begin
        entry_q[e]  <= in_i[write_lane[e][$clog2(InLanes)-1:0]];
        replay_q[e] <= in_replay_i[write_lane[e][$clog2(InLanes)-1:0]];
      end
    end
  end

  // Count the instructions that decode takes from replayed blocks
  always_comb begin
    ev_lpbuf_insns_o = '0;
    for (int unsigned k = 0; k < OutLanes; k++) begin
      if (dec_fire && dec_valid_o[k] && replay_q[ring_add(head_q, count_t'(k))]) begin
        ev_lpbuf_insns_o = ev_lpbuf_insns_o + 3'd1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Drop decoded from the flush itself, as the registered redirect must give it
  logic [Entries-1:0] flush_drop;

  always_comb begin
    logic [FtqIdxBits:0] flush_age;
    flush_age = flush_i.id - head_i;
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [FtqIdxBits:0] age;
      count_t position;
      age = entry_q[e].id - head_i;
      position = ring_dist(idx_t'(e), head_q);
      flush_drop[e] = flush_i.valid && position >= count_t'(pop_count) && position < count_q &&
          (age > flush_age || (entry_q[e].id == flush_i.id &&
                               (flush_i.whole || blk_len_t'(entry_q[e].off) >= flush_i.cut)));
    end
  end

  InputContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_valid_i & (in_valid_i + InLanes'(1))) == '0);
  NoOverflow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire |-> count_q + count_t'(in_count) <= count_t'(Entries));
  ShownStored_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(shown_q) <= count_q);
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Entries));
  HeadInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(head_q) < count_t'(Entries));
  DropIsSuffix_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> drop_suffix);

  // The registered redirect is the flush of its cycle, and both decodes drop the same lanes
  BackendIsFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      backend_valid_i |-> flush_i.valid && flush_i.src == SRC_BACKEND &&
      flush_i.id == backend_redir_i.id && flush_i.cut == backend_cut &&
      flush_i.whole == backend_whole);
  DropDecodesAgree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> drop == flush_drop);

  // Shown lanes hold until decode takes them
  for (genvar k = 0; k < OutLanes; k++) begin : gen_hold
    LaneHold_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_valid_o[k] && !dec_ready_i && !flush_i.valid |=>
        dec_valid_o[k] && $stable(
        dec_o[k]
    ));
  end
`endif

endmodule
