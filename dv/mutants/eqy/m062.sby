# Mutant m062 against the unmutated loop predictor, both started from reset
# The mutant lets the S3 record link to a record at its own FTQ index. That record is never valid
# when S3 writes, which the design asserts as S3SlotFree_A from the FTQ's in-order allocation and
# retire, so the proof takes that assertion as an assumption on the inputs. make formal proves the
# assertion itself from the order rules of the FTQ and the pipeline (dv/formal/ol_loop.sby). The
# proof reads the valid bit of every record from the unmutated copy, which holds the same state as
# the mutant while the miter holds. Bitwuzla closes the one-step induction in about five minutes,
# where yices ran for twelve minutes at depth 3 without a result.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -f gold.f --top ol_loop
prep -flatten -top ol_loop
memory_map
opt_clean
rename ol_loop gold
design -stash gold
read_slang --ignore-assertions -f gate.f --top ol_loop
prep -flatten -top ol_loop
memory_map
opt_clean
rename ol_loop gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -dff gold
expose -dff gate
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.record_q miter/w:gold.s3_fire
read_slang slot_free.sv --top m062_top
prep -flatten -top m062_top

[file slot_free.sv]
// Miter with reset asserted in the first cycle and the S3 record slot assumed free
module m062_top (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [5:0] s3_id_i
);
  localparam int unsigned Records = 32;
  localparam int unsigned RecordBits = 30;

  logic first = 1'b1;
  logic trigger;
  logic [Records*RecordBits-1:0] gold_records;
  logic gold_s3_fire;
  logic slot_valid;

  always_ff @(posedge clk_i) first <= 1'b0;

  // Reset both copies in the first cycle
  always_comb if (first) assume (!rst_ni);

  // Leave the other inputs open, so that they take any value in every cycle, the same in both copies
  miter check (
      .in_clk_i      (clk_i),
      .in_rst_ni     (rst_ni),
      .in_s3_id_i    (s3_id_i),
      .trigger       (trigger),
      .\gold.record_q (gold_records),
      .\gold.s3_fire  (gold_s3_fire)
  );

  // Assume S3SlotFree_A, with the valid bit at the top of each record
  assign slot_valid = gold_records[s3_id_i[4:0]*RecordBits+RecordBits-1];
  always_comb if (rst_ni && gold_s3_fire) assume (!slot_valid);

  // Start both copies from one state, then check every output and register
  always_comb if (first) assume (!trigger);
  always_comb assert (!trigger);
endmodule

[files]
gold
gate
gold.f
gate.f
