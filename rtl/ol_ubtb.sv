// Micro-BTB

module ol_ubtb
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,

    // Controls
    input logic    enable_i,
    input logic    clear_i,
    input ctx_id_t ctx_i,

    // S1 lookup
    input  logic        lookup_valid_i,
    input  pc_t         lookup_pc_i,
    output logic        lookup_hit_o,
    output ubtb_idx_t   lookup_idx_o,
    output ubtb_entry_t lookup_entry_o,
    output logic        lookup_stale_o,

    // BTB training write offered in the lookup cycle
    input logic     pending_valid_i,
    input btb_set_t pending_set_i,
    input logic     pending_region_i,

    // S3 fill or invalidate
    input logic            s3_valid_i,
    input pc_t             s3_pc_i,
    input ctx_id_t         s3_ctx_i,
    input logic            s3_btb_hit_i,
    input btb_set_t        s3_set_i,
    input btb_way_t        s3_way_i,
    input blk_desc_t       s3_desc_i,
    input logic      [1:0] s3_dir_i,

    // BTB coherence
    input logic     inval_valid_i,
    input btb_set_t inval_set_i,
    input logic     region_write_i,

    // Reclaimed context ID
    input logic    reclaim_i,
    input ctx_id_t reclaim_ctx_i,

    // Counted events
    output logic read_o,
    output logic write_o
);

  // Gate the clock
  // The clock runs in the cycle of an access, and ol_ctl adds the reset, drain, clear and sweep
  // cycles and the one after a disable.
  logic access;
  logic clk_gated;

  assign access = read_o || s3_valid_i || inval_valid_i || region_write_i || clear_i || reclaim_i;

  ol_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i || access),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  localparam int unsigned Entries = Cfg.ubtb_entries;
  localparam int unsigned IdxBits = $clog2(Entries);
  localparam int unsigned TreeBits = Entries - 1;
  localparam int unsigned EntryBits = $bits(ubtb_entry_t);

  typedef logic [TreeBits-1:0] tree_t;
  typedef logic [$clog2(TreeBits)-1:0] node_t;
  typedef logic [Entries-1:0] entry_mask_t;

  // Check the build
  if (Entries != UbtbEntries || (1 << IdxBits) != Entries) begin : gen_size_check
    $error("ol_ubtb needs a power-of-two entry count equal to UbtbEntries");
  end

  // Point every node on the path of an entry away from it
  function automatic tree_t tree_touch(tree_t tree, ubtb_idx_t idx);
    node_t node;
    for (int level = 0; level < IdxBits; level++) begin
      node = node_t'((1 << level) - 1 + (32'(idx) >> (IdxBits - level)));
      tree[node] = !idx[IdxBits-1-level];
    end
    return tree;
  endfunction

  // Follow the tree to the victim
  function automatic ubtb_idx_t tree_victim(tree_t tree);
    ubtb_idx_t idx;
    node_t node;
    idx = '0;
    for (int level = 0; level < IdxBits; level++) begin
      node = node_t'((1 << level) - 1 + (32'(idx) >> (IdxBits - level)));
      idx[IdxBits-1-level] = tree[node];
    end
    return idx;
  endfunction

  // Saturating 2-bit counter step
  function automatic logic [1:0] counter_step(logic [1:0] counter, logic up);
    if (up) begin
      return (counter == 2'd3) ? counter : counter + 2'd1;
    end
    return (counter == 2'd0) ? counter : counter - 2'd1;
  endfunction

  entry_mask_t valid_q;
  entry_mask_t valid_d;
  ubtb_entry_t [Entries-1:0] entry_q;
  tree_t plru_q;
  tree_t plru_d;

  entry_mask_t lookup_match;
  ubtb_idx_t lookup_idx;
  ubtb_entry_t lookup_entry;
  tree_t plru_after_hit;

  entry_mask_t s3_match;
  logic s3_present;
  ubtb_idx_t s3_match_idx;
  logic [1:0][1:0] s3_old_counter;
  logic free_found;
  ubtb_idx_t free_idx;
  ubtb_idx_t fill_idx;
  logic s3_write;
  logic s3_drop;
  entry_mask_t write_sel;
  ubtb_entry_t write_entry;
  logic inval_new_match;
  entry_mask_t ctx_match;

  // Search the lookup key
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      lookup_match[i] = enable_i && valid_q[i] && entry_q[i].start == lookup_pc_i &&
          entry_q[i].ctx == ctx_i;
    end
  end

  // Select the hit entry, keys are unique so the match is one-hot
  always_comb begin
    lookup_idx   = '0;
    lookup_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      lookup_idx   = lookup_idx | ({IdxBits{lookup_match[i]}} & ubtb_idx_t'(i));
      lookup_entry = lookup_entry | ({EntryBits{lookup_match[i]}} & entry_q[i]);
    end
  end

  assign lookup_hit_o = |lookup_match;

  // Flag a hit whose copy a write of this cycle may change
  // The offered write comes from the update queue later than the key compare settles, so its set
  // is compared once with the set of the selected entry instead of with every entry.
  assign lookup_stale_o = pending_valid_i &&
      (pending_region_i || (lookup_hit_o && lookup_entry.set == pending_set_i));
  assign lookup_idx_o = lookup_idx;
  assign lookup_entry_o = lookup_entry;

  // Touch the S1 hit first
  assign plru_after_hit = lookup_hit_o ? tree_touch(plru_q, lookup_idx) : plru_q;

  // Search the S3 key
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      s3_match[i] = valid_q[i] && entry_q[i].start == s3_pc_i && entry_q[i].ctx == s3_ctx_i;
    end
  end

  always_comb begin
    s3_match_idx   = '0;
    s3_old_counter = '0;
    for (int i = 0; i < Entries; i++) begin
      s3_match_idx   = s3_match_idx | ({IdxBits{s3_match[i]}} & ubtb_idx_t'(i));
      s3_old_counter = s3_old_counter | ({4{s3_match[i]}} & entry_q[i].ctr);
    end
  end

  assign s3_present = |s3_match;

  // Find the lowest invalid entry
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = ubtb_idx_t'(i);
      end
    end
  end

  // Select the written entry without the clear, which empties every entry anyway
  // The clear carries fence.i from the flush broadcast, late in the cycle, so it stays off the
  // payload enables.
  logic s3_fill;

  assign s3_fill  = s3_valid_i && s3_btb_hit_i && enable_i;
  assign s3_write = s3_fill && !clear_i;
  assign s3_drop  = s3_valid_i && !s3_btb_hit_i && s3_present;

  // Build the written entry
  always_comb begin
    write_entry.start = s3_pc_i;
    write_entry.ctx   = s3_ctx_i;
    write_entry.set   = s3_set_i;
    write_entry.way   = s3_way_i;
    write_entry.desc  = s3_desc_i;
    for (int s = 0; s < 2; s++) begin
      write_entry.ctr[s] = s3_present ?
          counter_step(s3_old_counter[s], s3_dir_i[s]) : (s3_dir_i[s] ? 2'd2 : 2'd1);
    end
  end

  // Match the coherence invalidation
  // Every way of the written set is dropped, because a write can change which way hits first.
  entry_mask_t inval_old_match;

  assign inval_new_match = s3_set_i == inval_set_i;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      inval_old_match[i] = entry_q[i].set == inval_set_i;
    end
  end

  // Match the entries of a reclaimed ID
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      ctx_match[i] = reclaim_i && entry_q[i].ctx == reclaim_ctx_i;
    end
  end

  // Prepare the next state with and without the S1 lookup
  // The lookup valid comes from the flush select of ol_ftq at the end of the S1 loop, so both
  // outcomes are formed from registers and the search, and it only picks one of them.
  tree_t [1:0] plru_after_lookup;
  ubtb_idx_t [1:0] fill_choice;
  entry_mask_t [1:0] write_choice;
  entry_mask_t [1:0] inval_choice;
  entry_mask_t [1:0] valid_kept;
  entry_mask_t [1:0] valid_inval;
  tree_t [1:0] plru_choice;

  assign plru_after_lookup[0] = plru_q;
  assign plru_after_lookup[1] = plru_after_hit;

  for (genvar c = 0; c < 2; c++) begin : gen_lookup_case
    // Choose the entry to write
    always_comb begin
      if (s3_present) begin
        fill_choice[c] = s3_match_idx;
      end else if (free_found) begin
        fill_choice[c] = free_idx;
      end else begin
        fill_choice[c] = tree_victim(plru_after_lookup[c]);
      end
    end

    always_comb begin
      write_choice[c] = '0;
      write_choice[c][fill_choice[c]] = s3_fill;
    end

    // Take the new set for the entry written
    always_comb begin
      for (int i = 0; i < Entries; i++) begin
        inval_choice[c][i] = write_choice[c][i] ? inval_new_match : inval_old_match[i];
      end
    end

    // Apply S3 write, S3 drop and invalidations in that order
    // A reclaim holds S1 until S2 to S4 are empty, so no S3 write meets the context match.
    always_comb begin
      valid_kept[c] = valid_q | write_choice[c];
      if (s3_drop) begin
        valid_kept[c] = valid_kept[c] & ~s3_match;
      end
      valid_kept[c]  = valid_kept[c] & ~ctx_match;
      valid_inval[c] = valid_kept[c] & ~inval_choice[c];
    end

    always_comb begin
      plru_choice[c] = plru_after_lookup[c];
      if (s3_write) begin
        plru_choice[c] = tree_touch(plru_choice[c], fill_choice[c]);
      end
      if (clear_i) begin
        plru_choice[c] = '0;
      end
    end
  end

  // Pick the lookup outcome
  assign fill_idx  = lookup_valid_i ? fill_choice[1] : fill_choice[0];
  assign write_sel = lookup_valid_i ? write_choice[1] : write_choice[0];
  assign plru_d    = lookup_valid_i ? plru_choice[1] : plru_choice[0];

  // Pick the invalidation last
  // A region write drops every entry, since any far slot may name the rewritten region. The BTB
  // write arrives later than the lookup valid, from the BTB's grant, so it picks last.
  entry_mask_t valid_kept_picked;
  entry_mask_t valid_inval_picked;

  assign valid_kept_picked  = lookup_valid_i ? valid_kept[1] : valid_kept[0];
  assign valid_inval_picked = lookup_valid_i ? valid_inval[1] : valid_inval[0];

  always_comb begin
    if (clear_i || !enable_i || region_write_i) begin
      valid_d = '0;
    end else if (inval_valid_i) begin
      valid_d = valid_inval_picked;
    end else begin
      valid_d = valid_kept_picked;
    end
  end

  // Update valid bits and tree
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= valid_d;
      plru_q  <= plru_d;
    end
  end

  // Write entry payload, qualified by its valid bit
  always_ff @(posedge clk_gated) begin
    for (int i = 0; i < Entries; i++) begin
      if (write_sel[i]) begin
        entry_q[i] <= write_entry;
      end
    end
  end

  assign read_o  = lookup_valid_i && enable_i;
  assign write_o = s3_write;

`ifndef SYNTHESIS
  // Assertions
  LookupOneHit_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) $onehot0(lookup_match));

  S3KeyOneHit_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) $onehot0(s3_match));

  NoWriteWhenDisabled_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !enable_i |-> !write_o);

  DisabledEmpty_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !enable_i |=> valid_q == '0);

  ClearEmpty_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) clear_i |=> valid_q == '0);

  WriteLands_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      s3_write && !(inval_valid_i && inval_new_match) && !region_write_i |=> valid_q[$past(
      fill_idx
  )]);

  FillFreeFirst_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      s3_write && !s3_present && free_found |-> !valid_q[fill_idx]);

  HitIsValid_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) lookup_hit_o |-> valid_q[lookup_idx_o]);

  NoFillInReclaim_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) reclaim_i |-> !s3_write);

  // The stale flag equals a search of every entry's set
  entry_mask_t pending_match;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      pending_match[i] = entry_q[i].set == pending_set_i;
    end
  end

  // The picked outcome equals the lookup applied to the tree first
  entry_mask_t inval_match;
  tree_t plru_lookup;
  ubtb_idx_t fill_expected;

  assign inval_match = lookup_valid_i ? inval_choice[1] : inval_choice[0];
  assign plru_lookup = (lookup_valid_i && lookup_hit_o) ? tree_touch(plru_q, lookup_idx) : plru_q;
  assign fill_expected = s3_present ? s3_match_idx : free_found ? free_idx : tree_victim(
      plru_lookup
  );

  PickedFillMatches_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) s3_fill |-> fill_idx == fill_expected);

  StaleMatchesSearch_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) lookup_stale_o == (pending_valid_i &&
      (pending_region_i || (lookup_match & pending_match) != '0)));

  WrittenSetGone_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) inval_valid_i |=> (valid_q & $past(
      inval_match
  )) == '0);

  RegionWriteEmpties_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) region_write_i |=> valid_q == '0);

  ReclaimedIdGone_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) reclaim_i |=> (valid_q & $past(
      ctx_match
  )) == '0);
`endif

endmodule
