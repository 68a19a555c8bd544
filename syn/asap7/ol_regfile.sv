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

  // Files below one macro's worth of bits stay in flops
  localparam int unsigned MinMacroBits = 512;
  localparam int unsigned MacroDepth = Depth <= 32 ? 32 : Depth <= 64 ? 64 : 128;
  localparam int unsigned MacroWidth = MacroDepth == 32 ? 46 : 64;
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned MacroBits = Columns * MacroWidth;

  if (Depth * Width < MinMacroBits) begin : gen_flops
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
    logic [    MacroBits-1:0] macro_wdata;
    logic [    MacroBits-1:0] macro_rdata;
    logic [MacroAddrBits-1:0] macro_waddr;
    logic [MacroAddrBits-1:0] macro_raddr;
    logic                     read_q;
    logic [        Width-1:0] hold_q;

    // Pad data to whole macros and addresses to the macro depth
    assign macro_wdata = MacroBits'(wdata_i);
    assign macro_waddr = MacroAddrBits'(waddr_i);
    assign macro_raddr = MacroAddrBits'(raddr_i);

    // Columns of macros
    for (genvar c = 0; c < Columns; c++) begin : gen_column
      if (MacroDepth == 32) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata[c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata[c*MacroWidth+:MacroWidth])
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (we_i),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (re_i),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata[c*MacroWidth+:MacroWidth])
        );
      end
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
    if (Depth > 128) begin : gen_depth_check
      $error("ol_regfile on ASAP7 maps files of at most 128 rows");
    end
  end

endmodule
