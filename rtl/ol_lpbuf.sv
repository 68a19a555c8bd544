// Loop buffer storage

module ol_lpbuf
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic store_clk_en_i,
    input logic rst_ni,

    // Controls
    input logic enable_i,
    input logic clear_i,

    // Captured blocks and replayed ones
    input  logic                                     cap_valid_i,
    input  lpbuf_blk_t                               cap_index_i,
    input  blk_len_t                                 cap_len_i,
    input  logic                                     cap_ok_i,
    input  logic       [Cfg.block_parcels-1:0][15:0] cap_parcels_i,
    input  lpbuf_blk_t                               rep_index_i,
    input  blk_len_t                                 rep_len_i,
    output logic                                     rep_served_o,
    input  lpbuf_blk_t                               rep_load_idx_i,
    output logic       [  Cfg.block_parcels:0][15:0] rep_load_data_o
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

  localparam int unsigned BodyParcels = Cfg.lpbuf_parcels;
  localparam int unsigned Blocks = Cfg.lpbuf_blocks;
  localparam int unsigned Parcels = Cfg.block_parcels;
  localparam int unsigned BodyBits = $clog2(Cfg.lpbuf_parcels);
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
  // instruction in a two-block loop, so the write data is forwarded by body position. Both
  // reads are prepared without the capture valid, which arrives late and only picks at the end.
  body_idx_t load_off;
  logic load_same;
  logic [Parcels:0][15:0] load_stored;
  logic [Parcels:0][15:0] load_beside;
  logic [Parcels:0][15:0] load_after;
  logic [Parcels:0][15:0] load_written;

  assign load_off  = block_off_q[rep_load_idx_i];
  assign load_same = cap_index_i == rep_load_idx_i;

  always_comb begin
    for (int unsigned k = 0; k <= Parcels; k++) begin
      body_idx_t position;
      body_idx_t distance;

      // Read the stored block
      position = load_off + body_idx_t'(k);
      load_stored[k] = body_q[position];

      // Forward a capture beside the replayed block
      distance = position - body_idx_t'(cap_base);
      if ({1'b0, distance} < (BodyBits + 1)'(cap_len_i)) begin
        load_beside[k] = cap_parcels_i[distance[ParcelBits-1:0]];
      end else begin
        load_beside[k] = load_stored[k];
      end

      // Forward a capture of the replayed block itself
      // Only block 0 is captured beside its own replay, in a one-block loop, and its place is
      // fixed. Other blocks read the stored place past the captured length, because a second
      // read at the fill point would add a full set of body multiplexers.
      if (blk_len_t'(k) < cap_len_i) begin
        load_after[k] = cap_parcels_i[ParcelBits'(k)];
      end else if (cap_index_i == '0) begin
        load_after[k] = body_q[k];
      end else begin
        load_after[k] = load_stored[k];
      end

      load_written[k] = load_same ? load_after[k] : load_beside[k];
    end
  end

  // Pick with the capture valid last
  assign rep_load_data_o = cap_valid_i ? load_written : load_stored;

  // Assertions
`ifndef SYNTHESIS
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

  // Read the window with the forwarding in front of the body read, as the pick must give it
  logic [Parcels:0][15:0] load_reference;

  always_comb begin
    body_idx_t reference_off;
    reference_off = cap_valid_i && load_same ? body_idx_t'(cap_base) : load_off;
    for (int unsigned k = 0; k <= Parcels; k++) begin
      body_idx_t position;
      body_idx_t distance;
      position = reference_off + body_idx_t'(k);
      distance = position - body_idx_t'(cap_base);
      if (cap_valid_i && {1'b0, distance} < (BodyBits + 1)'(cap_len_i)) begin
        load_reference[k] = cap_parcels_i[distance[ParcelBits-1:0]];
      end else begin
        load_reference[k] = body_q[position];
      end
    end
  end

  // Only a capture beside a load of its own nonzero index may read past its length elsewhere
  LoadPickAgrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cap_valid_i && load_same && cap_index_i != '0) |-> rep_load_data_o == load_reference);
`endif

endmodule
