// Loop predictor record order rules

module ol_loop_rules
  import ol_pkg::*;
#(
    parameter int unsigned Records = FtqEntries
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      s3_valid_i,
    input ftq_id_t   s3_id_i,
    // Only the valid bit, source, block and whole flag of the flush are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_flush_t flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      retire_valid_i,
    input ftq_id_t   retire_id_i
);

  // Follow the FTQ head and the next block to reach S3
  ftq_id_t oldest_q;
  ftq_id_t next_s3_q;
  ftq_id_t passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q  <= '0;
      next_s3_q <= '0;
    end else begin
      if (retire_valid_i) begin
        oldest_q <= oldest_q + ftq_id_t'(1);
      end
      if (flush_i.valid) begin
        next_s3_q <= flush_i.whole ? flush_i.id : flush_i.id + ftq_id_t'(1);
      end else if (s3_valid_i) begin
        next_s3_q <= next_s3_q + ftq_id_t'(1);
      end
    end
  end

  assign passed = next_s3_q - oldest_q;

  // Rules: the FTQ retires its head, a block that passed S3 and that no flush of the cycle removes
  // whole. Blocks reach S3 in order, each holding an FTQ entry. An S3 override names the S3 block,
  // and every other flush a block that passed S3.
  logic retire_in_order;
  logic retire_kept;
  logic s3_in_order;
  logic s3_in_queue;
  logic s3_override_at_s3;
  logic flush_passed_s3;

  assign retire_in_order = !retire_valid_i ||
      (retire_id_i == oldest_q && ftq_id_t'(retire_id_i - oldest_q) < passed);
  assign retire_kept = !(retire_valid_i && flush_i.valid && flush_i.whole &&
                         flush_i.id == retire_id_i);
  assign s3_in_order = !s3_valid_i || s3_id_i == next_s3_q;
  assign s3_in_queue = !s3_valid_i || ftq_id_t'(s3_id_i - oldest_q) < ftq_id_t'(Records);
  assign s3_override_at_s3 = !(flush_i.valid && flush_i.src == SRC_S3) ||
      (s3_valid_i && flush_i.id == s3_id_i && !flush_i.whole);
  assign flush_passed_s3 = !(flush_i.valid && flush_i.src != SRC_S3) ||
      ftq_id_t'(flush_i.id - oldest_q) < passed;

  // Assume the rules in the proof and check them in simulation
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      RetireInOrder_M : assume (retire_in_order);
      RetireKept_M : assume (retire_kept);
      S3Order_M : assume (s3_in_order);
      S3InQueue_M : assume (s3_in_queue);
      S3OverrideAtS3_M : assume (s3_override_at_s3);
      FlushPassedS3_M : assume (flush_passed_s3);
    end
  end
`else
  RetireInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_in_order);
  RetireKept_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_kept);
  S3Order_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_in_order);
  S3InQueue_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_in_queue);
  S3OverrideAtS3_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_override_at_s3);
  FlushPassedS3_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_passed_s3);
`endif

endmodule
