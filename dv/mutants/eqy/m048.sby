# Mutant m048 against the unmutated loop-buffer predictor, both started from reset
# The saturated run length differs (Blocks + 1 against Blocks + 2), so run_blocks_q is left out of
# the register comparison. Both values fail the Blocks limit in the same cycles, and the wrapper
# asserts that the two copies agree or hold exactly that pair, which keeps the induction closed.
# The data registers have no reset, so both copies are assumed to start from the same state.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -f gold.f --top ol_pred_lpbuf
prep -flatten -top ol_pred_lpbuf
memory_map
opt_clean
rename ol_pred_lpbuf gold
design -stash gold
read_slang --ignore-assertions -f gate.f --top ol_pred_lpbuf
prep -flatten -top ol_pred_lpbuf
memory_map
opt_clean
rename ol_pred_lpbuf gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff gold/w:* gold/w:run_blocks_q %d
expose -dff gate/w:* gate/w:run_blocks_q %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.run_blocks_q miter/w:gate.run_blocks_q
read_slang saturate_pair.sv --top m048_top
prep -flatten -top m048_top

[file saturate_pair.sv]
// Miter with reset asserted in the first cycle and the run lengths paired
module m048_top (
    input logic clk_i,
    input logic rst_ni
);
  localparam int unsigned Blocks = 8;

  logic first = 1'b1;
  logic [3:0] gold_blocks;
  logic [3:0] gate_blocks;
  logic trigger;

  always_ff @(posedge clk_i) first <= 1'b0;

  // Reset both copies in the first cycle
  always_comb if (first) assume (!rst_ni);

  // Leave the other inputs open, so that they take any value in every cycle, the same in both copies
  miter check (
      .in_clk_i           (clk_i),
      .in_rst_ni          (rst_ni),
      .trigger            (trigger),
      .\gold.run_blocks_q (gold_blocks),
      .\gate.run_blocks_q (gate_blocks)
  );

  // Start both copies from one state, then check every output and register
  always_comb if (first) assume (!trigger);
  always_comb assert (!trigger);

  // Check that the run lengths agree, or both sit at their saturated value
  always_comb
    assert (gold_blocks == gate_blocks ||
        (gold_blocks == 4'(Blocks + 1) && gate_blocks == 4'(Blocks + 2)));
endmodule

[files]
gold
gate
gold.f
gate.f
