// Fetch and prefetch pointers of the fetch target queue

module ol_ftq_fetch
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue state and the flush taken from each source, one-hot
    // The S3 override is taken when its bit and the late valid are both asserted.
    input logic                     ready_i,
    input ftq_id_t                  head_i,
    input ftq_id_t                  tail_i,
    input logic    [FtqEntries-1:0] replay_i,
    input logic    [           3:0] flush_take_i,
    input logic                     late_valid_i,
    input ftq_id_t [           3:0] flush_tail_i,

    // A block that needs a request may be allocated, and the request row came from forwarding
    input  logic alloc_request_i,
    input  logic req_forward_i,
    output logic req_read_o,
    output logic hint_read_o,

    // Fetch requests, kill and responses
    output logic    req_valid_o,
    input  logic    req_ready_i,
    output ftq_id_t req_id_o,
    output ftq_id_t req_next_id_o,
    output logic    kill_o,
    input  logic    rsp_fire_i,
    output ftq_id_t rsp_id_o,

    // Prefetch hints
    output logic    prefetch_valid_o,
    input  logic    prefetch_ready_i,
    output logic    prefetch_ahead_o,
    output ftq_id_t prefetch_id_o,
    output ftq_id_t prefetch_next_id_o
);

  // Next block to request, oldest unanswered request, next block to hint
  ftq_id_t fetch_q;
  ftq_id_t fetch_d;
  ftq_id_t rsp_q;
  ftq_id_t rsp_d;
  ftq_id_t prefetch_q;
  ftq_id_t prefetch_d;
  logic prefetch_offered_q;

  // Measure ages from the oldest entry
  ftq_id_t used;
  ftq_id_t fetch_age;
  ftq_id_t rsp_age;
  ftq_id_t prefetch_age;

  assign used = tail_i - head_i;
  assign fetch_age = fetch_q - head_i;
  assign rsp_age = rsp_q - head_i;
  assign prefetch_age = prefetch_q - head_i;

  // Select the flush
  logic [3:0] flush_take;
  logic [3:0] early_take;
  logic flush_valid;
  ftq_id_t flush_tail;
  ftq_id_t flush_tail_age;

  always_comb begin
    early_take = flush_take_i;
    early_take[SRC_S3] = 1'b0;
    flush_take = flush_take_i;
    flush_take[SRC_S3] = flush_take_i[SRC_S3] && late_valid_i;
  end

  always_comb begin
    flush_tail = '0;
    for (int k = 0; k < 4; k++) begin
      flush_tail |= flush_tail_i[k] & {$bits(ftq_id_t) {flush_take[k]}};
    end
  end
  assign flush_valid = flush_take != '0;
  assign flush_tail_age = flush_tail - head_i;

  // Decide removal per source from its early block ID, so that a late override valid only selects
  // the result on its way to the fetch port
  logic [3:0] source_removes;
  logic [3:0] source_passes;
  logic early_removed;
  logic late_removes;
  logic fetch_removed;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      source_removes[k] = fetch_age >= flush_tail_i[k] - head_i;
      source_passes[k]  = fetch_age > flush_tail_i[k] - head_i;
    end
  end
  assign early_removed = (early_take & source_removes) != '0;
  assign late_removes  = flush_take_i[SRC_S3] && source_removes[SRC_S3];
  assign fetch_removed = early_removed || (late_valid_i && late_removes);

  // Kill when a flush removes a block with an unanswered request
  logic waiting;
  logic early_kill;
  logic late_kill;

  assign waiting = rsp_q != fetch_q;
  assign early_kill = (early_take & source_passes) != '0 && waiting;
  assign late_kill = flush_take_i[SRC_S3] && source_passes[SRC_S3] && waiting;
  assign kill_o = early_kill || (late_valid_i && late_kill);

  // Offer the oldest block not yet requested
  logic req_fire;
  ftq_id_t fetch_next;
  ftq_id_t rsp_next;

  // Step over a replayed block once every earlier request is answered, so that the response
  // pointer never rests on a block that will get no response
  logic fetch_replay;
  logic fetch_skip;

  assign fetch_replay = replay_i[fetch_q[FtqIdxBits-1:0]];
  assign fetch_skip = ready_i && fetch_q != tail_i && !fetch_removed && fetch_replay &&
      rsp_q == fetch_q;

  // Let the S3 override valid only mask a request prepared without it
  logic req_early;

  assign req_early = ready_i && fetch_q != tail_i && !early_removed && !fetch_replay;
  assign req_valid_o = req_early && !(late_valid_i && late_removes);
  assign req_id_o = fetch_q;
  assign req_fire = req_valid_o && req_ready_i;
  assign rsp_id_o = rsp_q;
  assign fetch_next = fetch_q + ftq_id_t'(req_fire || fetch_skip);
  assign rsp_next = rsp_q + ftq_id_t'(rsp_fire_i || fetch_skip);

  // Rewind fetch to the oldest unanswered request after a kill
  always_comb begin
    fetch_d = fetch_next;
    rsp_d   = rsp_next;
    if (kill_o) begin
      fetch_d = rsp_age < flush_tail_age ? rsp_q : flush_tail;
      rsp_d   = fetch_d;
    end else if (flush_valid) begin
      fetch_d = fetch_removed ? flush_tail : fetch_next;
      rsp_d   = rsp_next - head_i > flush_tail_age ? flush_tail : rsp_next;
    end
  end

  // Hint the block two or more ahead of the fetch pointer, holding an offer until fetch reaches it
  ftq_id_t prefetch_cand;
  ftq_id_t prefetch_min;
  logic prefetch_hold;
  logic prefetch_fire;

  assign prefetch_min = fetch_q + ftq_id_t'(2);
  assign prefetch_hold = prefetch_offered_q && prefetch_age < used && prefetch_age > fetch_age;
  assign prefetch_ahead_o = !prefetch_hold && prefetch_age < fetch_age + ftq_id_t'(2);
  assign prefetch_cand = prefetch_ahead_o ? prefetch_min : prefetch_q;

  logic prefetch_skip;

  assign prefetch_skip = ready_i && prefetch_cand - head_i < used &&
      replay_i[prefetch_cand[FtqIdxBits-1:0]];
  assign prefetch_valid_o = ready_i && prefetch_cand - head_i < used && !prefetch_skip;
  assign prefetch_fire = prefetch_valid_o && prefetch_ready_i;

  always_comb begin
    prefetch_d = prefetch_cand + ftq_id_t'(prefetch_fire || prefetch_skip);
    if (flush_valid && prefetch_d - head_i > flush_tail_age) begin
      prefetch_d = flush_tail;
    end
  end

  // Give the next fetch and hint pointers to the readers of the block start
  assign req_next_id_o = fetch_d;
  assign prefetch_id_o = prefetch_cand;
  assign prefetch_next_id_o = prefetch_d;

  // Find blocks from the oldest unanswered request to the tail that still want a request
  // A kill rewinds fetch to the oldest unanswered request, so those blocks count as waiting.
  logic [FtqEntries-1:0] request_mask;
  ftq_id_t request_span;
  logic request_possible;

  assign request_span = tail_i - rsp_q;

  always_comb begin
    for (int e = 0; e < FtqEntries; e++) begin
      request_mask[e] = {1'b0, ftq_idx_t'(e) - rsp_q[FtqIdxBits-1:0]} < request_span &&
          !replay_i[e];
    end
  end
  assign request_possible = request_mask != '0 || alloc_request_i;

  // Enable the start reads only where a request or hint can leave in the next cycle
  // These terms never look at this cycle's flush. A flush either keeps the fetch pointer, moves it
  // to the new tail where nothing waits, or kills and rewinds it to a block counted above. A held
  // request keeps its row in the file output, unless that row came from forwarding.
  logic req_held;

  assign req_held = ready_i && fetch_q != tail_i && !fetch_replay && !req_ready_i && rsp_q == fetch_q;
  assign req_read_o = request_possible && !(req_held && !req_forward_i);
  assign hint_read_o = (request_possible && request_span >= ftq_id_t'(2)) ||
      (prefetch_valid_o && !prefetch_ready_i);

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= '0;
      rsp_q <= '0;
      prefetch_q <= '0;
      prefetch_offered_q <= 1'b0;
    end else begin
      fetch_q <= fetch_d;
      rsp_q <= rsp_d;
      prefetch_q <= prefetch_d;
      prefetch_offered_q <= prefetch_valid_o && !prefetch_ready_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  FlushOneHot_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(flush_take_i));
  LateTakeAlone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_take_i[SRC_S3] |-> early_take == '0);
  KillSplit_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_o == ((flush_take & source_passes) != '0 && waiting));
  RequestSplit_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o == (ready_i && fetch_q != tail_i && !fetch_removed && !fetch_replay));
  ReqStable_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !req_ready_i |=> fetch_removed || (req_valid_o && $stable(
      req_id_o
  )));
  KillQuiet_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_o |-> !req_valid_o && !rsp_fire_i);
  RequestNotReplayed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> !fetch_replay);
  ResponseNotReplayed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_q != fetch_q |-> !replay_i[rsp_q[FtqIdxBits-1:0]]);
  ResponseOutstanding_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_fire_i |-> rsp_q != fetch_q);
  PointerOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_age <= fetch_age && fetch_age <= used && fetch_age <= prefetch_age);
  PrefetchAhead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_valid_o && !prefetch_hold |-> prefetch_cand - head_i >= fetch_age + ftq_id_t'(2));
  PrefetchStable_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_valid_o && !prefetch_ready_i |=>
      (prefetch_valid_o && $stable(
      prefetch_cand
  )) || prefetch_age >= used || prefetch_age <= fetch_age);
`endif

endmodule
