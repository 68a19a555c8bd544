// fakeregfile_64x64 simulation model

// One write and one read port. A read returns the row one clock after it is requested and the
// output is unknown after a cycle without a read. A read of the row written in the same cycle
// returns unknown bits, because the macro does not specify which value it gives.
module fakeregfile_64x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] memory[0:63];
  integer row;

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < 64; row = row + 1) begin
        memory[row] <= {64{1'bx}};
      end
    end
  end

  // Read one row
  always @(posedge rclk) begin
    if (ren_in !== 1'b1 || ^raddr_in === 1'bx) begin
      rdata_out <= {64{1'bx}};
    end else if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
      rdata_out <= {64{1'bx}};
    end else begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
