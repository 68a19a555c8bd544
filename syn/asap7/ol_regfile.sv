// Register file wrapper on ASAP7 macros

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

  localparam int unsigned MaxFlopBits = 4096;
  localparam int unsigned MacroDepth = 32;
  localparam int unsigned MacroWidth = 46;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned MacroBits = Columns * MacroWidth;

  // Keep small files in flops
  if (Depth * Width <= MaxFlopBits) begin : gen_flops
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= memory_q[raddr_i];
      end
    end
  end else begin : gen_macros
    logic [MacroBits-1:0] macro_wdata;
    logic [MacroBits-1:0] macro_rdata;
    logic                 read_q;
    logic [    Width-1:0] hold_q;

    // Pad write data to whole macros
    assign macro_wdata = MacroBits'(wdata_i);

    // Columns of 32x46 macros
    for (genvar c = 0; c < Columns; c++) begin : gen_column
      fakeregfile_32x46 u_macro (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(macro_rdata[c*MacroWidth+:MacroWidth])
      );
    end

    // Hold read data until the next read
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (read_q) begin
        hold_q <= macro_rdata[Width-1:0];
      end
    end

    assign rdata_o = read_q ? macro_rdata[Width-1:0] : hold_q;

    // Check parameters
    if (Depth != MacroDepth) begin : gen_depth_check
      $error("ol_regfile on ASAP7 maps only 32-row files over 4,096 bits to macros");
    end
  end

endmodule
