# Mutant m043 against the unmutated control block, both started from reset
# eqy cannot prove this row, because it starts matched registers from any state and the reset
# values of ubtb_on_q differ. Every other register is exposed and compared as well, which makes
# the equality inductive, and ubtb_on_q is left out because it differs in the cycle after reset.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -f gold.f --top ol_ctl
prep -flatten -top ol_ctl
rename ol_ctl gold
design -stash gold
read_slang --ignore-assertions -f gate.f --top ol_ctl
prep -flatten -top ol_ctl
rename ol_ctl gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff gold/w:* gold/w:ubtb_on_q %d
expose -dff gate/w:* gate/w:ubtb_on_q %d
miter -equiv -flatten -make_assert gold gate miter
read_slang reset_first.sv --top m043_top
prep -flatten -top m043_top

[file reset_first.sv]
// Miter with reset asserted in the first cycle
module m043_top (
    input logic clk_i,
    input logic rst_ni
);
  logic first = 1'b1;

  always_ff @(posedge clk_i) first <= 1'b0;

  // Reset both copies in the first cycle
  always_comb if (first) assume (!rst_ni);

  // Leave the other inputs open, so that they take any value in every cycle, the same in both copies
  miter check (
      .in_clk_i (clk_i),
      .in_rst_ni(rst_ni)
  );
endmodule

[files]
gold
gate
gold.f
gate.f
