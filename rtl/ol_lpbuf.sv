// Instruction buffer and decode port

module ol_lpbuf
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type decode_t = ol_decode_t
) (
    input logic clk_i,
    input logic store_clk_en_i,
    input logic rst_ni,

    // Controls
    // The enable and the clear act on the loop storage only. A clear never empties the
    // instruction buffer, whose instructions nothing would fetch again.
    input logic      enable_i,
    input logic      clear_i,
    // Only the block, cut and whole fields of a flush matter to the buffer.
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_flush_t flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ftq_id_t   head_i,

    // Loop storage, written by captured blocks and read by replayed ones
    input  logic                                     cap_valid_i,
    input  lpbuf_blk_t                               cap_index_i,
    input  blk_len_t                                 cap_len_i,
    input  logic                                     cap_ok_i,
    input  logic       [Cfg.block_parcels-1:0][15:0] cap_parcels_i,
    input  lpbuf_blk_t                               rep_index_i,
    input  blk_len_t                                 rep_len_i,
    output logic                                     rep_served_o,
    input  lpbuf_blk_t                               rep_load_idx_i,
    output logic       [  Cfg.block_parcels:0][15:0] rep_load_data_o,

    // From predecode
    input  logic    [PredecWidth-1:0] in_valid_i,
    output logic                      in_ready_o,
    input  decode_t [PredecWidth-1:0] in_i,
    input  logic                      in_replay_i,

    // Decode port
    output logic    [DecodeWidth-1:0] dec_valid_o,
    input  logic                      dec_ready_i,
    output decode_t [DecodeWidth-1:0] dec_o,

    // Counted events
    output logic [2:0] ev_lpbuf_insns_o
);

  // Gate the loop storage clock
  logic clk_store;

  // The clock runs for every captured block, and ol_ctl adds the reset, drain and clear cycles.
  ol_clock_gate u_store_clock_gate (
      .clk_i    (clk_i),
      .en_i     (store_clk_en_i || cap_valid_i),
      .test_en_i(1'b0),
      .clk_o    (clk_store)
  );

  localparam int unsigned Entries = Cfg.ibuf_insns;
  localparam int unsigned InLanes = Cfg.predec_width;
  localparam int unsigned OutLanes = Cfg.decode_width;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned CountBits = $clog2(Entries + 1);
  localparam int unsigned InCountBits = $clog2(InLanes + 1);
  localparam int unsigned OutCountBits = $clog2(OutLanes + 1);

  typedef logic [IdxBits-1:0] idx_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [InCountBits-1:0] in_count_t;
  typedef logic [OutCountBits-1:0] out_count_t;

  // Step a buffer index around the ring
  function automatic idx_t ring_add(idx_t base, count_t step);
    logic [CountBits:0] sum;
    sum = {1'b0, count_t'(base)} + {1'b0, step};
    if (sum >= (CountBits + 1)'(Entries)) begin
      sum = sum - (CountBits + 1)'(Entries);
    end
    return idx_t'(sum);
  endfunction

  // Distance from base to index around the ring
  function automatic count_t ring_dist(idx_t index, idx_t base);
    if (index >= base) begin
      return count_t'(index - base);
    end
    return count_t'(Entries) - count_t'(base - index);
  endfunction

  decode_t entry_q[Entries];
  logic [Entries-1:0] replay_q;
  idx_t head_q;
  count_t count_q;
  out_count_t shown_q;

  in_count_t in_count;
  logic in_fire;
  logic dec_fire;
  out_count_t pop_count;
  idx_t tail;
  count_t write_lane[Entries];
  logic [Entries-1:0] drop;
  count_t drop_count;
  logic drop_suffix;
  count_t count_next;
  out_count_t shown_next;

  // Count offered lanes
  always_comb begin
    in_count = '0;
    for (int unsigned k = 0; k < InLanes; k++) begin
      if (in_valid_i[k]) begin
        in_count = in_count_t'(k + 1);
      end
    end
  end

  // Take a full beat only when it fits and no flush is under way
  assign in_ready_o = count_q <= count_t'(Entries - InLanes) && !flush_i.valid;
  assign in_fire = in_ready_o && in_valid_i[0];

  // Decode port
  always_comb begin
    for (int unsigned k = 0; k < OutLanes; k++) begin
      dec_valid_o[k] = out_count_t'(k) < shown_q;
      dec_o[k] = entry_q[ring_add(head_q, count_t'(k))];
    end
  end
  assign dec_fire  = dec_ready_i && dec_valid_o[0];
  assign pop_count = dec_fire ? shown_q : '0;

  // Mark instructions past the flush point, a suffix in program order
  always_comb begin
    logic [FtqIdxBits:0] flush_age;
    flush_age  = flush_i.id - head_i;
    drop_count = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [FtqIdxBits:0] age;
      parcel_t off;
      count_t position;
      age = entry_q[e].id - head_i;
      off = entry_q[e].off;
      position = ring_dist(idx_t'(e), head_q);
      drop[e] = flush_i.valid && position >= count_t'(pop_count) && position < count_q &&
          (age > flush_age ||
           (entry_q[e].id == flush_i.id && (flush_i.whole || blk_len_t'(off) >= flush_i.cut)));
      drop_count = drop_count + count_t'(drop[e]);
    end
  end

  // Check that the dropped instructions are the youngest ones
  always_comb begin
    drop_suffix = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      count_t position;
      position = ring_dist(idx_t'(e), head_q);
      if (position >= count_q - drop_count && position < count_q && !drop[e]) begin
        drop_suffix = 1'b0;
      end
    end
  end

  // Next occupancy
  always_comb begin
    if (flush_i.valid) begin
      count_next = count_q - count_t'(pop_count) - drop_count;
    end else begin
      count_next = count_q - count_t'(pop_count) + (in_fire ? count_t'(in_count) : '0);
    end
  end

  // Lanes shown to decode change only after a transfer or a flush
  always_comb begin
    out_count_t limit;
    limit = count_next > count_t'(OutLanes) ? out_count_t'(OutLanes) : out_count_t'(count_next);
    if (dec_fire || shown_q == '0) begin
      shown_next = limit;
    end else if (flush_i.valid && limit < shown_q) begin
      shown_next = limit;
    end else begin
      shown_next = shown_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      shown_q <= '0;
    end else begin
      head_q  <= ring_add(head_q, count_t'(pop_count));
      count_q <= count_next;
      shown_q <= shown_next;
    end
  end

  // Write the incoming lanes behind the tail
  assign tail = ring_add(head_q, count_q);
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      write_lane[e] = ring_dist(idx_t'(e), tail);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (in_fire && write_lane[e] < count_t'(in_count)) begin
        entry_q[e]  <= in_i[write_lane[e][$clog2(InLanes)-1:0]];
        replay_q[e] <= in_replay_i;
      end
    end
  end

  // Count the instructions that decode takes from replayed blocks
  always_comb begin
    ev_lpbuf_insns_o = '0;
    for (int unsigned k = 0; k < OutLanes; k++) begin
      if (dec_fire && dec_valid_o[k] && replay_q[ring_add(head_q, count_t'(k))]) begin
        ev_lpbuf_insns_o = ev_lpbuf_insns_o + 3'd1;
      end
    end
  end

  // Loop storage

  localparam int unsigned BodyParcels = Cfg.lpbuf_insns;
  localparam int unsigned Blocks = Cfg.lpbuf_blocks;
  localparam int unsigned Parcels = Cfg.block_parcels;
  localparam int unsigned BodyBits = $clog2(Cfg.lpbuf_insns);
  localparam int unsigned FillBits = BodyBits + 2;

  typedef logic [BodyBits-1:0] body_idx_t;
  typedef logic [FillBits-1:0] fill_t;

  logic [15:0] body_q[BodyParcels];
  body_idx_t block_off_q[Blocks];
  blk_len_t block_len_q[Blocks];
  logic kept_q;
  logic [LpbufBlockBits:0] written_q;
  fill_t fill_q;

  fill_t cap_base;
  fill_t cap_end;
  logic cap_fits;
  logic cap_in_order;

  // Place a captured block after the ones before it
  assign cap_base = cap_index_i == '0 ? '0 : fill_q;
  assign cap_end = cap_base + fill_t'(cap_len_i);
  assign cap_fits = cap_end <= fill_t'(BodyParcels);
  assign cap_in_order = cap_index_i == '0 || {1'b0, cap_index_i} == written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q    <= 1'b0;
      written_q <= '0;
      fill_q    <= '0;
    end else begin
      if (cap_valid_i) begin
        kept_q    <= (cap_index_i == '0 || kept_q) && cap_ok_i && cap_fits && cap_in_order;
        written_q <= {1'b0, cap_index_i} + 1'b1;
        fill_q    <= cap_fits ? cap_end : fill_t'(BodyParcels);
      end
      if (clear_i || !enable_i) begin
        kept_q <= 1'b0;
      end
    end
  end

  // Write the parcels of the block at its place in the body
  // The storage runs on its own gated clock, which is open only in capture cycles.
  always_ff @(posedge clk_store) begin
    if (cap_valid_i && cap_fits) begin
      block_off_q[cap_index_i] <= body_idx_t'(cap_base);
      block_len_q[cap_index_i] <= cap_len_i;
      for (int unsigned p = 0; p < BodyParcels; p++) begin
        body_idx_t distance;
        distance = body_idx_t'(p) - body_idx_t'(cap_base);
        if ({1'b0, distance} < (BodyBits + 1)'(cap_len_i)) begin
          body_q[p] <= cap_parcels_i[distance[ParcelBits-1:0]];
        end
      end
    end
  end

  // Serve a replayed block only from a kept capture and with its recorded length
  assign rep_served_o = kept_q && {1'b0, rep_index_i} < written_q &&
      rep_len_i == block_len_q[rep_index_i];

  // Read the parcels of the replayed block that predecode loads, and the parcel after them
  // The first replay of a loop loads in the cycle its last captured block is written. That block
  // is the replayed one in a one-block loop and holds the second half of a straddling
  // instruction in a two-block loop, so the write data is forwarded by body position.
  body_idx_t load_off;

  always_comb begin
    load_off = block_off_q[rep_load_idx_i];
    if (cap_valid_i && cap_index_i == rep_load_idx_i) begin
      load_off = body_idx_t'(cap_base);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k <= Parcels; k++) begin
      body_idx_t position;
      body_idx_t distance;
      position = load_off + body_idx_t'(k);
      distance = position - body_idx_t'(cap_base);
      if (cap_valid_i && {1'b0, distance} < (BodyBits + 1)'(cap_len_i)) begin
        rep_load_data_o[k] = cap_parcels_i[distance[ParcelBits-1:0]];
      end else begin
        rep_load_data_o[k] = body_q[position];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  InputContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_valid_i & (in_valid_i + InLanes'(1))) == '0);
  NoOverflow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire |-> count_q + count_t'(in_count) <= count_t'(Entries));
  ShownStored_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(shown_q) <= count_q);
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Entries));
  HeadInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_t'(head_q) < count_t'(Entries));
  DropIsSuffix_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i.valid |-> drop_suffix);
  ServedInBody_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rep_served_o |-> fill_t'(block_off_q[rep_index_i]) + fill_t'(rep_len_i) <= fill_q);
  KeptFits_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_q |-> fill_q <= fill_t'(BodyParcels));

  // A straddling instruction finds its second half at the start of the next captured block
  NextBlockFollows_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_q && {1'b0, rep_load_idx_i} + 1'b1 < written_q |->
      block_off_q[rep_load_idx_i] + body_idx_t'(block_len_q[rep_load_idx_i]) ==
      block_off_q[rep_load_idx_i + 1'b1]);

  // Shown lanes hold until decode takes them
  for (genvar k = 0; k < OutLanes; k++) begin : gen_hold
    LaneHold_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_valid_o[k] && !dec_ready_i && !flush_i.valid |=>
        dec_valid_o[k] && $stable(
        dec_o[k]
    ));
  end
`endif

endmodule
