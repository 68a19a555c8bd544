// Clock gate wrapper

module ol_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic enable_latch;

  // Hold enable while the clock is high
  always_latch begin
    if (!clk_i) begin
      enable_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latch;

endmodule
