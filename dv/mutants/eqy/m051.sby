# Mutant m051 against the unmutated tagged table, both started from reset
# s2_bypass_q reaches only the selection of the S2 line, which feeds no register, so it is left out
# of the register comparison. In the cycle reset ends both copies still hold their reset values, and
# the line then differs on s2_line_o and upd_rsp_o.rdata while neither carries data. The wrapper
# therefore passes s2_line_o only in the cycle after a prediction read that the table used, and
# upd_rsp_o.rdata only with rdata_valid, which is when ol_tage and ol_update read them. The read
# data of each macro becomes an input that both copies share, and the request, write enable,
# address and write data of each macro become outputs that the miter compares. Both copies
# therefore drive their macros alike in every cycle, which is what makes the shared read data
# follow from one array state.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -f gold.f data_valid.sv --top m051_table
prep -flatten -top m051_table
expose -input w:u_table.gen_half*.u_sram.rdata_o
expose w:u_table.gen_half*.u_sram.req_i w:u_table.gen_half*.u_sram.we_i w:u_table.gen_half*.u_sram.addr_i w:u_table.gen_half*.u_sram.wdata_i
opt_clean
rename m051_table gold
design -stash gold
read_slang --ignore-assertions -f gate.f data_valid.sv --top m051_table
prep -flatten -top m051_table
expose -input w:u_table.gen_half*.u_sram.rdata_o
expose w:u_table.gen_half*.u_sram.req_i w:u_table.gen_half*.u_sram.we_i w:u_table.gen_half*.u_sram.addr_i w:u_table.gen_half*.u_sram.wdata_i
opt_clean
rename m051_table gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff gold/w:* gold/w:u_table.s2_bypass_q %d
expose -dff gate/w:* gate/w:u_table.s2_bypass_q %d
miter -equiv -flatten -make_outputs gold gate miter
read_slang reset_first.sv --top m051_top
prep -flatten -top m051_top

[file data_valid.sv]
// Tagged table with its data outputs passed only while they carry data
module m051_table
  import ol_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic                   filter_i,
    input  logic                   sweep_i,
    input  sram_row_t              sweep_row_i,
    input  logic                   rd_valid_i,
    input  logic                   rd_filtered_i,
    input  tage_row_t              rd_row_i,
    input  tage_tag_t              rd_tag_i,
    output tage_row_t              s2_row_o,
    output tage_tag_t              s2_tag_o,
    output logic             [1:0] s2_hit_o,
    output tage_line_t             s2_line_o,
    input  ol_tage_upd_req_t       upd_req_i,
    output ol_tage_upd_rsp_t       upd_rsp_o,
    output logic             [1:0] read_count_o
);
  logic read_q;
  tage_line_t line;
  ol_tage_upd_rsp_t rsp;

  // Remember a prediction read that the table used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_valid_i && !sweep_i && !rd_filtered_i;
    end
  end

  ol_tage_table u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .filter_i     (filter_i),
      .sweep_i      (sweep_i),
      .sweep_row_i  (sweep_row_i),
      .rd_valid_i   (rd_valid_i),
      .rd_filtered_i(rd_filtered_i),
      .rd_row_i     (rd_row_i),
      .rd_tag_i     (rd_tag_i),
      .s2_row_o     (s2_row_o),
      .s2_tag_o     (s2_tag_o),
      .s2_hit_o     (s2_hit_o),
      .s2_line_o    (line),
      .upd_req_i    (upd_req_i),
      .upd_rsp_o    (rsp),
      .read_count_o (read_count_o)
  );

  // Pass the data outputs only while they carry data
  assign s2_line_o = read_q ? line : '0;

  always_comb begin
    upd_rsp_o = rsp;
    if (!rsp.rdata_valid) begin
      upd_rsp_o.rdata = '0;
    end
  end
endmodule

[file reset_first.sv]
// Miter with reset asserted in the first cycle and both copies started from one state
module m051_top (
    input logic clk_i,
    input logic rst_ni
);
  logic first = 1'b1;
  logic trigger;

  always_ff @(posedge clk_i) first <= 1'b0;

  // Reset both copies in the first cycle
  always_comb if (first) assume (!rst_ni);

  // Leave the other inputs open, so that they take any value in every cycle, the same in both copies
  miter check (
      .in_clk_i (clk_i),
      .in_rst_ni(rst_ni),
      .trigger  (trigger)
  );

  // Start both copies from one state, then check every output and register
  always_comb if (first) assume (!trigger);
  always_comb assert (!trigger);
endmodule

[files]
gold
gate
gold.f
gate.f
