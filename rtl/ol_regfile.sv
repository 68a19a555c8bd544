// Register file wrapper

module ol_regfile #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];

  // Write row
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      memory_q[waddr_i] <= wdata_i;
    end
  end

  // Read row before a same-cycle write lands
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= memory_q[raddr_i];
    end
  end

  // Check parameters
  if (Depth < 2) begin : gen_depth_check
    $error("ol_regfile needs Depth of at least 2");
  end

  // Assertions
  WriteAddrInRange_A :
  assert property (@(posedge clk_i) !we_i || int'(waddr_i) < int'(Depth));
  ReadAddrInRange_A :
  assert property (@(posedge clk_i) !re_i || int'(raddr_i) < int'(Depth));

endmodule
