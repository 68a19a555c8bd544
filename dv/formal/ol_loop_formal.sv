// Loop predictor record slot proof harness

module ol_loop_formal
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,
    input logic clear_i,

    input logic rd_valid_i,
    input pc_t  rd_pc_i,

    input logic     s3_valid_i,
    input ftq_id_t  s3_id_i,
    input ol_pred_t s3_pred_i,

    input ol_flush_t flush_i,

    input logic       retire_valid_i,
    input ftq_id_t    retire_id_i,
    input logic       upd_valid_i,
    input ol_update_t upd_i
);

  localparam int unsigned Records = FtqEntries;

  ol_loop_rsp_t rsp;
  loop_count_t [LoopEntries-1:0] spec;
  logic read;
  logic [LoopIdxBits:0] write_count;

  // Offer the broadcast flush on the port of its source
  ol_flush_t redir_flush;
  ol_flush_t ovr_s4;
  ol_flush_t ovr_s3;

  assign redir_flush = flush_i.valid && (flush_i.src == SRC_BACKEND || flush_i.src == SRC_DECODE) ?
      flush_i : '0;
  assign ovr_s4 = flush_i.valid && flush_i.src == SRC_S4 ? flush_i : '0;
  assign ovr_s3 = flush_i.valid && flush_i.src == SRC_S3 ? flush_i : '0;

  ol_loop dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .clear_i       (clear_i),
      .rd_valid_i    (rd_valid_i),
      .rd_pc_i       (rd_pc_i),
      .rsp_o         (rsp),
      .s3_valid_i    (s3_valid_i),
      .s3_id_i       (s3_id_i),
      .s3_pred_i     (s3_pred_i),
      .redir_flush_i (redir_flush),
      .ovr_s4_i      (ovr_s4),
      .ovr_s3_i      (ovr_s3),
      .flush_i       (flush_i),
      .retire_valid_i(retire_valid_i),
      .retire_id_i   (retire_id_i),
      .upd_valid_i   (upd_valid_i),
      .upd_i         (upd_i),
      .spec_o        (spec),
      .read_o        (read),
      .write_count_o (write_count)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // Assume the order rules of the FTQ and the prediction pipeline
  ol_loop_rules #(
      .Records(Records)
  ) u_rules (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s3_valid_i    (s3_valid_i),
      .s3_id_i       (s3_id_i),
      .flush_i       (flush_i),
      .retire_valid_i(retire_valid_i),
      .retire_id_i   (retire_id_i)
  );

  function automatic logic passed_s3(ftq_id_t id);
    return ftq_id_t'(id - u_rules.oldest_q) < u_rules.passed;
  endfunction

  // Keep the records inside the blocks that passed S3 and are not retired, at most a full queue
  logic records_in_flight;

  always_comb begin
    records_in_flight = 1'b1;
    for (int i = 0; i < Records; i++) begin
      if (dut.record_q[i].valid && !passed_s3({dut.record_q[i].wrap, ftq_idx_t'(i)})) begin
        records_in_flight = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      PassedInQueue_A : assert (u_rules.passed <= ftq_id_t'(Records));
      RecordsInFlight_A : assert (records_in_flight);
    end
  end

  // Prove the design's S3SlotFree_A
  always_comb begin
    if (rst_ni && dut.s3_fire) begin
      S3SlotFree_A : assert (!dut.record_q[s3_id_i[FtqIdxBits-1:0]].valid);
    end
  end

  // Reach the cases the proof speaks of, so that the assumptions leave them open
  logic [Records-1:0] valid_records;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      valid_records[i] = dut.record_q[i].valid;
    end
  end

  S3BesideRecords_C :
  cover property (@(posedge clk_i) rst_ni && dut.s3_fire && $countones(valid_records) >= 2);

  S3OverrideWrite_C :
  cover property (@(posedge clk_i) rst_ni && dut.s3_fire && dut.s3_override && valid_records != '0);

  S3WithRetire_C :
  cover property (@(posedge clk_i) rst_ni && dut.s3_fire && retire_valid_i && valid_records != '0);

  FlushWithRetire_C :
  cover property (@(posedge clk_i) rst_ni && flush_i.valid && flush_i.src != SRC_S3 &&
                  retire_valid_i && valid_records != '0);

  // Leave the outputs open
  logic unused_outputs;
  assign unused_outputs = ^{rsp, spec, read, write_count};

endmodule
