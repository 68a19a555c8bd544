// Single-port SRAM wrapper

module ol_sram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];

  // Write row
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      memory_q[addr_i] <= wdata_i;
    end
  end

  // Read row, hold output until the next read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= memory_q[addr_i];
    end
  end

  // Check parameters
  if (Depth < 2) begin : gen_depth_check
    $error("ol_sram_sp needs Depth of at least 2");
  end

  // Assertions
  AddrInRange_A :
  assert property (@(posedge clk_i) req_i |-> int'(addr_i) < int'(Depth));

endmodule
