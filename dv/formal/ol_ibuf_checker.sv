// Instruction buffer checker

module ol_ibuf_checker
  import ol_pkg::*;
#(
    parameter int unsigned Entries = 24,
    parameter int unsigned InLanes = PredecWidth,
    parameter int unsigned OutLanes = DecodeWidth,
    parameter type decode_t = ol_decode_t
) (
    input logic clk_i,
    input logic rst_ni,

    input ol_flush_t flush_i,
    input ftq_id_t   head_i,

    input logic    [InLanes-1:0] in_valid_i,
    input logic                  in_ready_o,
    input decode_t [InLanes-1:0] in_i,

    input logic    [OutLanes-1:0] dec_valid_o,
    input logic                   dec_ready_i,
    input decode_t [OutLanes-1:0] dec_o
);

  localparam int unsigned CountBits = $clog2(Entries + 1);

  typedef logic [CountBits-1:0] count_t;

  // Age of a block ID from the FTQ head
  function automatic ftq_id_t age_of(ftq_id_t id);
    return id - head_i;
  endfunction

  localparam int unsigned IdxBits = $clog2(Entries);

  typedef logic [IdxBits-1:0] idx_t;

  // Step a place around the ring
  function automatic idx_t ring_add(idx_t base, count_t step);
    logic [CountBits:0] sum;
    sum = {1'b0, count_t'(base)} + {1'b0, step};
    if (sum >= (CountBits + 1)'(Entries)) sum = sum - (CountBits + 1)'(Entries);
    return idx_t'(sum);
  endfunction

  // Expected contents in a ring from the oldest place
  decode_t expected_q[Entries];
  idx_t oldest_q;
  count_t count_q;
  count_t rank[Entries];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      if (idx_t'(e) >= oldest_q) rank[e] = count_t'(idx_t'(e) - oldest_q);
      else rank[e] = count_t'(Entries) - count_t'(oldest_q - idx_t'(e));
    end
  end

  // Transfers of this cycle
  count_t in_count;
  count_t shown;
  logic   in_fire;
  logic   dec_fire;
  count_t popped;

  always_comb begin
    in_count = '0;
    for (int k = 0; k < InLanes; k++) begin
      if (in_valid_i[k]) in_count = count_t'(k + 1);
    end
    shown = '0;
    for (int k = 0; k < OutLanes; k++) begin
      if (dec_valid_o[k]) shown = count_t'(k + 1);
    end
  end

  assign in_fire  = in_ready_o && in_valid_i[0];
  assign dec_fire = dec_ready_i && dec_valid_o[0];
  assign popped   = dec_fire ? shown : '0;

  // Mark the instructions a flush removes: every one not taken in this cycle that lies past the
  // cut of the flushed block or in a younger block
  logic [Entries-1:0] removed;
  count_t removed_count;
  logic removed_suffix;

  always_comb begin
    removed_count = '0;
    for (int e = 0; e < Entries; e++) begin
      removed[e] = flush_i.valid && rank[e] >= popped && rank[e] < count_q &&
          (age_of(expected_q[e].id) > age_of(flush_i.id) ||
           (expected_q[e].id == flush_i.id &&
            (flush_i.whole || blk_len_t'(expected_q[e].off) >= flush_i.cut)));
      removed_count += count_t'(removed[e]);
    end
    removed_suffix = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (removed[e] && rank[e] + count_t'(1) < count_q && !removed[ring_add(idx_t'(e), 1)]) begin
        removed_suffix = 1'b0;
      end
    end
  end

  // Pop the delivered lanes, drop the flushed suffix and append the accepted lanes
  count_t count_next;

  always_comb begin
    count_next = count_q - popped - removed_count;
    if (in_fire) count_next = count_next + in_count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q <= '0;
      count_q  <= '0;
    end else begin
      oldest_q <= ring_add(oldest_q, popped);
      count_q  <= count_next;
    end
  end

  // Place lane k at the k-th place behind the youngest instruction
  idx_t   tail;
  count_t behind_tail[Entries];

  assign tail = ring_add(oldest_q, count_q);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      if (idx_t'(e) >= tail) behind_tail[e] = count_t'(idx_t'(e) - tail);
      else behind_tail[e] = count_t'(Entries) - count_t'(tail - idx_t'(e));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (in_fire && behind_tail[e] < in_count) begin
        expected_q[e] <= in_i[behind_tail[e][$clog2(InLanes)-1:0]];
      end
    end
  end

  // Check the shown lanes against the expected contents
  logic lanes_match;
  logic lanes_contiguous;

  always_comb begin
    lanes_match = 1'b1;
    lanes_contiguous = 1'b1;
    for (int k = 0; k < OutLanes; k++) begin
      if (dec_valid_o[k] && (count_t'(k) >= count_q || dec_o[k] != expected_q[ring_add(
              oldest_q, count_t'(k)
          )])) begin
        lanes_match = 1'b0;
      end
      if (k > 0 && dec_valid_o[k] && !dec_valid_o[k-1]) lanes_contiguous = 1'b0;
    end
  end

  // Remember the lanes of the last cycle and whether decode took them
  logic fired_q;
  logic held_q;
  logic [OutLanes-1:0] valid_q;
  decode_t [OutLanes-1:0] lanes_q;
  logic lanes_held;
  count_t full_show;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 1'b0;
      held_q  <= 1'b0;
      valid_q <= '0;
    end else begin
      fired_q <= dec_fire;
      held_q  <= dec_valid_o[0] && !dec_ready_i && !flush_i.valid;
      valid_q <= dec_valid_o;
    end
  end

  always_ff @(posedge clk_i) lanes_q <= dec_o;

  always_comb begin
    lanes_held = 1'b1;
    for (int k = 0; k < OutLanes; k++) begin
      if (valid_q[k] && !(dec_valid_o[k] && dec_o[k] == lanes_q[k])) lanes_held = 1'b0;
    end
  end

  assign full_show = count_q < count_t'(OutLanes) ? count_q : count_t'(OutLanes);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      CountInRange_A : assert (count_q <= count_t'(Entries));
      NoOverflow_A : assert (!in_fire || count_q + in_count <= count_t'(Entries));
      ReadyWhenRoom_A :
      assert (flush_i.valid || count_q > count_t'(Entries - InLanes) || in_ready_o);
      LanesMatch_A : assert (lanes_match && lanes_contiguous);
      ShownWhenHeld_A : assert (dec_valid_o[0] == (count_q != '0));
      RefillAfterTransfer_A : assert (!fired_q || shown == full_show);
      LanesHold_A : assert (!held_q || lanes_held);
      FlushRemovesSuffix_A : assert (removed_suffix);
    end
  end
`else
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Entries));

  NoOverflow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_fire |-> count_q + in_count <= count_t'(Entries));

  ReadyWhenRoom_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !flush_i.valid && count_q <= count_t'(Entries - InLanes) |-> in_ready_o);

  LanesMatch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_match && lanes_contiguous);

  ShownWhenHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_o[0] == (count_q != '0));

  RefillAfterTransfer_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_fire |=> shown == full_show);

  LanesHold_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid_o[0] && !dec_ready_i && !flush_i.valid |=> lanes_held);

  FlushRemovesSuffix_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> removed_suffix);
`endif

endmodule
