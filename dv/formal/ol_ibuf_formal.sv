// Instruction buffer proof harness

module ol_ibuf_formal
  import ol_pkg::*;
#(
    // The buffer reads only the block ID and offset of an instruction and moves the rest whole,
    // so one payload bit stands for the decode fields. A wider payload only slows the induction
    // step.
    parameter type decode_t = struct packed {
      ftq_id_t id;
      parcel_t off;
      logic    payload;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input ol_flush_t    flush_i,
    input logic         backend_valid_i,
    input ol_redirect_t backend_redir_i,
    input ftq_id_t      head_i,

    input logic    [PredecWidth-1:0] in_valid_i,
    input decode_t [PredecWidth-1:0] in_i,
    input logic    [PredecWidth-1:0] in_replay_i,
    input logic                      dec_ready_i
);

`ifndef OL_FORMAL_IBUF
  `define OL_FORMAL_IBUF 24
`endif
  localparam int unsigned Entries = `OL_FORMAL_IBUF;

  // Size the buffer, the one size of the configuration that this proof changes
  function automatic ol_cfg_t formal_cfg();
    ol_cfg_t cfg;
    cfg = OL_CFG;
    cfg.ibuf_insns = Entries;
    return cfg;
  endfunction

  localparam ol_cfg_t Cfg = formal_cfg();
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned CountBits = $clog2(Entries + 1);

  logic in_ready;
  logic [DecodeWidth-1:0] dec_valid;
  decode_t [DecodeWidth-1:0] dec;
  logic [2:0] lpbuf_insns;

  ol_ibuf #(
      .Cfg       (Cfg),
      .redirect_t(ol_redirect_t),
      .decode_t  (decode_t)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .backend_valid_i (backend_valid_i),
      .backend_redir_i (backend_redir_i),
      .head_i          (head_i),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready),
      .in_i            (in_i),
      .in_replay_i     (in_replay_i),
      .dec_valid_o     (dec_valid),
      .dec_ready_i     (dec_ready_i),
      .dec_o           (dec),
      .ev_lpbuf_insns_o(lpbuf_insns)
  );

  // Check the buffer with the payload type of this proof
  ol_ibuf_checker #(
      .Entries (Entries),
      .InLanes (PredecWidth),
      .OutLanes(DecodeWidth),
      .decode_t(decode_t)
  ) u_checker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .head_i     (head_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready && !flush_i.valid),
      .in_i       (in_i),
      .dec_valid_o(dec_valid),
      .dec_ready_i(dec_ready_i),
      .dec_o      (dec)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // Program order from the FTQ head
  function automatic ftq_id_t age_of(ftq_id_t id);
    return id - head_i;
  endfunction

  function automatic logic precedes(decode_t a, decode_t b);
    return age_of(a.id) < age_of(b.id) || (a.id == b.id && a.off < b.off);
  endfunction

  logic [CountBits-1:0] count;
  decode_t youngest;

  // Step a place around the ring
  function automatic logic [IdxBits-1:0] ring_add(int unsigned base, int unsigned step);
    int unsigned sum;
    sum = base + step;
    if (sum >= Entries) sum = sum - Entries;
    return IdxBits'(sum);
  endfunction

  assign count = u_checker.count_q;
  assign youngest = u_checker.expected_q[ring_add(u_checker.oldest_q, count-1'b1)];

  // Offer lanes contiguous from lane 0, in program order behind the buffered instructions, from
  // blocks in flight
  always_comb begin
    for (int k = 0; k < PredecWidth; k++) begin
      if (k > 0 && in_valid_i[k]) assume (in_valid_i[k-1] && precedes(in_i[k-1], in_i[k]));
      if (in_valid_i[k]) assume (age_of(in_i[k].id) < ftq_id_t'(FtqEntries));
    end
    if (in_valid_i[0] && count != '0) assume (precedes(youngest, in_i[0]));
    if (flush_i.valid) assume (age_of(flush_i.id) < ftq_id_t'(FtqEntries));
  end

  // Flush a back-end redirect as the FTQ forms it
  // Decode redirects and overrides name blocks that predecode still holds, so their flushes
  // reach no buffered instruction. The buffer checks both rules in simulation.
  blk_len_t backend_cut;

  assign backend_cut = backend_redir_i.cut_before ? blk_len_t'(backend_redir_i.off) :
      blk_len_t'(backend_redir_i.off) + insn_parcels(
      backend_redir_i.rvc
  );

  always_comb begin
    if (backend_valid_i) begin
      assume (flush_i.valid && flush_i.id == backend_redir_i.id && flush_i.cut == backend_cut &&
              flush_i.whole == (backend_redir_i.cut_before && backend_redir_i.off == '0));
    end
    if (flush_i.valid && !backend_valid_i) assume (u_checker.removed == '0);
  end

  // Retire blocks one at a time and never one with an instruction still in the buffer
  ftq_id_t head_q;

  always_ff @(posedge clk_i) head_q <= head_i;

  always_comb begin
    if (!first_q && rst_ni) assume (head_i == head_q || head_i == head_q + ftq_id_t'(1));
    if (count != '0)
      assume (age_of(u_checker.expected_q[u_checker.oldest_q].id) < ftq_id_t'(FtqEntries));
  end

  // Tie the buffer's ring to the checker's ring
  logic entries_match;
  logic list_in_order;
  logic ages_in_range;

  always_comb begin
    entries_match = 1'b1;
    list_in_order = 1'b1;
    ages_in_range = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (u_checker.rank[e] < count && age_of(
              u_checker.expected_q[e].id
          ) >= ftq_id_t'(FtqEntries)) begin
        ages_in_range = 1'b0;
      end
      if (u_checker.rank[e] < count && dut.entry_q[e] != u_checker.expected_q[e]) begin
        entries_match = 1'b0;
      end
      if (u_checker.rank[e] + 1'b1 < count && !precedes(
              u_checker.expected_q[e], u_checker.expected_q[ring_add(e, 1)]
          )) begin
        list_in_order = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      HeadInRange_A : assert (int'(dut.head_q) < int'(Entries));
      HeadMatches_A : assert (dut.head_q == u_checker.oldest_q);
      CountMatches_A : assert (dut.count_q == count);
      ShownInRange_A : assert (int'(dut.shown_q) <= DecodeWidth);
      EntriesMatch_A : assert (entries_match);
      DropMatches_A : assert (dut.drop == u_checker.removed);
      DropCountMatches_A : assert (dut.drop_count == u_checker.removed_count);
      ListInOrder_A : assert (list_in_order);
      AgesInRange_A : assert (ages_in_range);
    end
  end

  // Reach a full buffer, a flush of part of it and a transfer of four lanes
  Full_C :
  cover property (@(posedge clk_i) rst_ni && count == (CountBits)'(Entries));

  PartFlush_C :
  cover property (@(posedge clk_i) rst_ni && flush_i.valid && u_checker.removed_count != '0 &&
                  u_checker.removed_count < count);

  FourLanes_C :
  cover property (@(posedge clk_i) rst_ni && dec_ready_i && dec_valid == '1);

  // Leave the event output open
  logic unused_events;
  assign unused_events = ^lpbuf_insns;

endmodule
