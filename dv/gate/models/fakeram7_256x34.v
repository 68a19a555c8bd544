// fakeram7_256x34 simulation model

// Reads return the row one clock after the access. The output is unknown after a write or an
// idle cycle, and the whole array is unknown after an access with an unknown enable or address,
// so that the gate-level run fails wherever the design relies on either.
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);

  reg [33:0] memory[0:255];
  integer row;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {34{1'bx}};
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      for (row = 0; row < 256; row = row + 1) begin
        memory[row] <= {34{1'bx}};
      end
      rd_out <= {34{1'bx}};
    end else if (we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= {34{1'bx}};
    end else begin
      rd_out <= memory[addr_in];
    end
  end

endmodule
