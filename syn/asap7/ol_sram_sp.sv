// Single-port SRAM wrapper on ASAP7 macros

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

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned WideBits = 64;
  localparam int unsigned WideColumns = Width / WideBits;
  localparam int unsigned TailBits = Width % WideBits;
  localparam int unsigned TailMacroBits = TailBits == 0 ? 0 : TailBits <= 32 ? 32 :
      TailBits <= 34 ? 34 : WideBits;
  localparam int unsigned MacroBits = WideColumns * WideBits + TailMacroBits;

  logic [MacroBits-1:0] macro_wdata;
  logic [MacroBits-1:0] macro_rdata;
  logic                 read_q;
  logic [    Width-1:0] hold_q;

  // Pad write data to whole macros
  assign macro_wdata = MacroBits'(wdata_i);

  // Wide columns
  for (genvar c = 0; c < WideColumns; c++) begin : gen_wide
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata[c*WideBits+:WideBits]),
        .rd_out (macro_rdata[c*WideBits+:WideBits])
    );
  end

  // Narrow tail column
  if (TailMacroBits == 32) begin : gen_tail32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata[WideColumns*WideBits+:32]),
        .rd_out (macro_rdata[WideColumns*WideBits+:32])
    );
  end else if (TailMacroBits == 34) begin : gen_tail34
    fakeram7_256x34 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata[WideColumns*WideBits+:34]),
        .rd_out (macro_rdata[WideColumns*WideBits+:34])
    );
  end else if (TailMacroBits == WideBits) begin : gen_tail64
    fakeram_256x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata[WideColumns*WideBits+:WideBits]),
        .rd_out (macro_rdata[WideColumns*WideBits+:WideBits])
    );
  end

  // Hold read data until the next read
  // The macro output changes on a write and is undefined after an idle cycle, while the wrapper
  // keeps the last read row, so the row is captured after each read.
  always_ff @(posedge clk_i) begin
    read_q <= req_i && !we_i;
    if (read_q) begin
      hold_q <= macro_rdata[Width-1:0];
    end
  end

  assign rdata_o = read_q ? macro_rdata[Width-1:0] : hold_q;

  // Check parameters
  if (Depth != MacroDepth) begin : gen_depth_check
    $error("ol_sram_sp on ASAP7 is built from 256-row macros only");
  end

endmodule
