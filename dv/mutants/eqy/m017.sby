# Mutant m017 against the unmutated return stack, both started from reset
# The mutant sets defer_q at reset, so the first cycle after a reset retires record 0.
# That changes nothing unless an S3 operation, a redirect, an override, a flush or a retire
# arrives in that cycle. The wrapper assumes that none does, and m017.env.ys proves it on the
# whole design. Every other register is exposed and compared, and defer_q is compared too except
# in the cycle after a reset, which makes the equality inductive at depth 2. The same miter
# without the assumption fails at step 2.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -f gold.f --top ol_ras
prep -flatten -top ol_ras
memory_map
opt_clean
rename ol_ras gold
design -stash gold
read_slang --ignore-assertions -f gate.f --top ol_ras
prep -flatten -top ol_ras
memory_map
opt_clean
rename ol_ras gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff gold/w:* gold/w:defer_q %d
expose -dff gate/w:* gate/w:defer_q %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.defer_q miter/w:gate.defer_q
read_slang gold/rtl/ol_pkg.sv idle_after_reset.sv --top m017_top
prep -flatten -top m017_top

[file idle_after_reset.sv]
// Miter with reset asserted in the first cycle and no transfer in the cycle after any reset
module m017_top
  import ol_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      s3_valid_i,
    input logic      backend_valid_i,
    input logic      decode_valid_i,
    input ol_flush_t ovr_s4_i,
    input ol_flush_t flush_i,
    input logic      retire_valid_i
);
  logic trigger;
  logic gold_flag;
  logic gate_flag;
  logic first = 1'b1;
  logic after_reset = 1'b0;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
    after_reset <= !rst_ni;
  end

  // Reset both copies in the first cycle
  always_comb if (first) assume (!rst_ni);

  // Offer no transfer in the first cycle after a reset, as the prediction pipeline, the FTQ and
  // the boundary registers of ol_bpu all leave reset empty
  always_comb
    if (after_reset)
      assume (!s3_valid_i && !backend_valid_i && !decode_valid_i && !ovr_s4_i.valid &&
          !flush_i.valid && !retire_valid_i);

  // Leave the other inputs open, so that they take any value in every cycle, the same in both copies
  miter check (
      .in_clk_i          (clk_i),
      .in_rst_ni         (rst_ni),
      .in_s3_valid_i     (s3_valid_i),
      .in_backend_valid_i(backend_valid_i),
      .in_decode_valid_i (decode_valid_i),
      .in_ovr_s4_i       (ovr_s4_i),
      .in_flush_i        (flush_i),
      .in_retire_valid_i (retire_valid_i),
      .trigger           (trigger),
      .\gold.defer_q (gold_flag),
      .\gate.defer_q (gate_flag)
  );

  // Check every output and register, and defer_q outside reset and the cycle after it
  always_comb if (!first) assert (!trigger);
  always_comb if (!first && rst_ni && !after_reset) assert (gold_flag == gate_flag);
endmodule

[files]
gold
gate
gold.f
gate.f
