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
    input logic [  IdxBits:0] pending,

    // Checker state for the same array
    input logic [       IdxBits:0] fifo_count,
    input logic [     IdxBits-1:0] fifo_head,
    input logic [CheckRowBits-1:0] fifo_rows [Depth],
    input logic [             3:0] starve,
    input logic                    hold_due
);

  // Compare the live rows
  logic rows_match;

  always_comb begin
    logic [IdxBits-1:0] distance;
    rows_match = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      distance = IdxBits'(i) - port_head;
      if ({1'b0, distance} < port_count && fifo_rows[i] != CheckRowBits'(port_rows[i])) begin
        rows_match = 1'b0;
      end
    end
  end

  CountWithinPending_A :
  assert property (@(posedge clk_i) !rst_ni || port_count <= pending);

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
