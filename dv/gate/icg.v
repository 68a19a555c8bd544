// Clock gate cell for the flattened netlist

// The Liberty file gives ICGx1 no function, so Yosys flattens this model of it: a latch that is
// open while the clock is low, and an AND with the clock.
module ICGx1_ASAP7_75t_R (
    output wire GCLK,
    input  wire ENA,
    input  wire SE,
    input  wire CLK
);

  reg enable_q;

  always @* begin
    if (!CLK) enable_q = ENA | SE;
  end

  assign GCLK = CLK & enable_q;

endmodule
