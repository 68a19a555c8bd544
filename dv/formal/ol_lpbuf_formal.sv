// Instruction buffer proof harness

module ol_lpbuf_formal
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

    input logic      enable_i,
    input logic      clear_i,
    input ol_flush_t flush_i,
    input ftq_id_t   head_i,

    input logic                                cap_valid_i,
    input lpbuf_blk_t                          cap_index_i,
    input blk_len_t                            cap_len_i,
    input logic                                cap_ok_i,
    input logic       [BlockParcels-1:0][15:0] cap_parcels_i,
    input lpbuf_blk_t                          rep_index_i,
    input blk_len_t                            rep_len_i,
    input lpbuf_blk_t                          rep_load_idx_i,

    input logic    [PredecWidth-1:0] in_valid_i,
    input decode_t [PredecWidth-1:0] in_i,
    input logic                      in_replay_i,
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

  logic rep_served;
  logic [BlockParcels:0][15:0] rep_load_data;
  logic in_ready;
  logic [DecodeWidth-1:0] dec_valid;
  decode_t [DecodeWidth-1:0] dec;
  logic [2:0] lpbuf_insns;

  // The loop storage clock is the core clock, open in every cycle
  ol_lpbuf #(
      .Cfg     (Cfg),
      .decode_t(decode_t)
  ) dut (
      .clk_i           (clk_i),
      .store_clk_en_i  (1'b1),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .clear_i         (clear_i),
      .flush_i         (flush_i),
      .head_i          (head_i),
      .cap_valid_i     (cap_valid_i),
      .cap_index_i     (cap_index_i),
      .cap_len_i       (cap_len_i),
      .cap_ok_i        (cap_ok_i),
      .cap_parcels_i   (cap_parcels_i),
      .rep_index_i     (rep_index_i),
      .rep_len_i       (rep_len_i),
      .rep_served_o    (rep_served),
      .rep_load_idx_i  (rep_load_idx_i),
      .rep_load_data_o (rep_load_data),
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
  ol_lpbuf_checker #(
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
      .in_ready_o (in_ready),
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

  // Leave the loop storage outputs open
  logic unused_outputs;
  assign unused_outputs = ^{rep_served, rep_load_data, lpbuf_insns};

endmodule
