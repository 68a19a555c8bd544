// Clock gate model for proofs

module ol_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  // Pass the clock straight through
  // A proof runs on one clock and cannot take a clock derived through the gate's latch, so every
  // harness that reads this model ties the enable high, and the model checks that it stays high.
  assign clk_o = clk_i;

  always_comb begin
    EnableHigh_A : assert (en_i || test_en_i);
  end

endmodule
