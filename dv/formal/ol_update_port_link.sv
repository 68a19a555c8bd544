// Port engine lemmas for the update queue proofs

module ol_update_port_link #(
    parameter int unsigned Depth = 4,
    parameter int unsigned RowBits = 8,
    parameter int unsigned CheckRowBits = 9,
    localparam int unsigned IdxBits = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Port engine state
    input logic [  IdxBits:0] port_count,
    input logic [IdxBits-1:0] port_head,
    input logic [RowBits-1:0] port_rows [Depth],
    input logic [        2:0] port_wait,
    input logic               port_hold,
    input logic [IdxBits-1:0] port_idx  [Depth],

    // Queue state and completions of the same array
    input logic [  Depth-1:0] pending,
    input logic [IdxBits-1:0] queue_head,
    input logic               done,
    input logic [IdxBits-1:0] done_idx,
    input logic               complete,

    // Checker state for the same array
    input logic [       IdxBits:0] fifo_count,
    input logic [     IdxBits-1:0] fifo_head,
    input logic [CheckRowBits-1:0] fifo_rows [Depth],
    input logic [             3:0] starve,
    input logic                    hold_due
);

  // Compare the live rows and walk the queue positions of the waiting updates
  logic rows_match;
  logic idx_pending;
  logic idx_in_order;
  logic done_at_oldest;

  function automatic logic [IdxBits-1:0] age_of(logic [IdxBits-1:0] position);
    return position - queue_head;
  endfunction

  always_comb begin
    logic [IdxBits-1:0] distance;
    logic [IdxBits-1:0] here;
    logic [IdxBits-1:0] next;
    rows_match = 1'b1;
    idx_pending = 1'b1;
    idx_in_order = 1'b1;
    done_at_oldest = !done || pending[done_idx];
    for (int i = 0; i < Depth; i++) begin
      distance = IdxBits'(i) - port_head;
      if ({1'b0, distance} < port_count && fifo_rows[i] != CheckRowBits'(port_rows[i])) begin
        rows_match = 1'b0;
      end
      here = port_idx[port_head+IdxBits'(i)];
      next = port_idx[port_head+IdxBits'(i+1)];
      if (i < int'(port_count) && !pending[here]) idx_pending = 1'b0;
      if (i + 1 < int'(port_count) && age_of(here) >= age_of(next)) idx_in_order = 1'b0;
      if (done && pending[i] && age_of(IdxBits'(i)) < age_of(done_idx)) done_at_oldest = 1'b0;
    end
  end

  CountMatchesPending_A :
  assert property (@(posedge clk_i) !rst_ni || port_count == (IdxBits + 1)'($countones(pending)));

  IdxPending_A :
  assert property (@(posedge clk_i) !rst_ni || idx_pending);

  IdxInOrder_A :
  assert property (@(posedge clk_i) !rst_ni || idx_in_order);

  DoneShown_A :
  assert property (@(posedge clk_i) !rst_ni || done == complete);

  DoneAtOldest_A :
  assert property (@(posedge clk_i) !rst_ni || done_at_oldest);

  CountMatches_A :
  assert property (@(posedge clk_i) !rst_ni || fifo_count == port_count);

  HeadMatches_A :
  assert property (@(posedge clk_i) !rst_ni || fifo_head == port_head);

  RowsMatch_A :
  assert property (@(posedge clk_i) !rst_ni || rows_match);

  WaitMatches_A :
  assert property (@(posedge clk_i) !rst_ni || starve == {1'b0, port_wait});

  HoldMatches_A :
  assert property (@(posedge clk_i) !rst_ni || hold_due == port_hold);

endmodule
