// Main BTB with region table

module ol_btb
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type upd_req_t = ol_btb_upd_req_t,
    parameter type upd_rsp_t = ol_btb_upd_rsp_t
) (
    input logic clk_i,
    input logic clk_en_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      waypred_i,
    input logic      filter_i,
    input logic      clear_i,
    input ol_sweep_t sweep_i,

    // Region invalidation of a reclaimed context ID
    input logic    reclaim_i,
    input ctx_id_t reclaim_ctx_i,

    // S1 read, S2 result
    input  logic        rd_valid_i,
    input  logic        rd_filtered_i,
    input  btb_way_t    rd_way_i,
    input  pc_t         rd_pc_i,
    input  ctx_id_t     rd_ctx_i,
    output ol_btb_rsp_t rsp_o,

    // Pseudo-LRU touch of a micro-BTB hit that skipped the read
    input  logic     touch_valid_i,
    input  btb_set_t touch_set_i,
    input  btb_way_t touch_way_i,
    // Way miss of the block in its first S2 cycle
    output logic     way_hold_o,
    input  logic     hold_cancel_i,

    // Training port
    input  upd_req_t upd_req_i,
    output upd_rsp_t upd_rsp_o,

    // Region lookup for the training write
    input  upper_t      region_upper_i,
    input  ctx_id_t     region_ctx_i,
    output logic        region_hit_o,
    output region_idx_t region_idx_o,

    // Micro-BTB coherence
    output logic region_write_o,

    // Training write, with its way and the counts in the cycle after it
    output logic           wr_valid_o,
    output btb_way_t       wr_way_o,
    output logic     [3:0] read_count_o,
    output logic           write_o
);

  // Gate the clock
  // The clock runs in the cycle of an access and the two cycles after it, and ol_ctl adds the
  // reset, drain, clear and sweep cycles.
  logic access;
  logic access_q;
  logic access_prev_q;
  logic clk_gated;

  // Count a training request as an access, granted or not
  // A refused request meets a sweep, a prediction read or the settling cycle after one, which
  // open the clock anyway, so the grant stays off the enable.
  logic pred_access;

  assign pred_access = rd_valid_i && enable_i && !(rd_filtered_i && filter_i);
  assign access = pred_access || touch_valid_i || upd_req_i.valid || reclaim_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      access_prev_q <= 1'b0;
    end else begin
      access_q <= access;
      access_prev_q <= access_q;
    end
  end

  ol_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en_i || access || access_q || access_prev_q),
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  localparam int unsigned Sets = Cfg.btb_sets;
  localparam int unsigned Ways = Cfg.btb_ways;
  localparam int unsigned Rows = Cfg.sram_rows;
  localparam int unsigned Halves = Sets / Rows;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned TreeBits = Ways - 1;
  localparam int unsigned EntryBits = $bits(btb_entry_t);
  localparam int unsigned ReadCountBits = 4;

  typedef logic [TreeBits-1:0] tree_t;
  typedef logic [$clog2(TreeBits)-1:0] node_t;
  typedef logic [Ways-1:0] way_mask_t;

  // Arbitration and macro ports for one outcome of the S1 read
  typedef struct packed {
    logic claim;
    logic gnt;
    logic train_read;
    logic train_write;
    logic train_bypass;
    logic [Halves-1:0] pred_half_en;
    logic [Halves-1:0] train_half_en;
    logic [Halves-1:0][Ways-1:0] req;
    logic [Halves-1:0][Ways-1:0] we;
    sram_row_t [Halves-1:0] addr;
    logic [ReadCountBits-1:0] read_count;
  } read_outcome_t;

  // Check the build
  if (Sets != BtbSets || Ways != BtbWays || Rows != SramRows || Halves != 2) begin : gen_size_check
    $error("ol_btb is built for two halves of SramRows sets and the package sizes");
  end

  // Point every node on the path of a way away from it
  function automatic tree_t tree_touch(tree_t tree, btb_way_t way);
    node_t node;
    for (int level = 0; level < WayBits; level++) begin
      node = node_t'((1 << level) - 1 + (32'(way) >> (WayBits - level)));
      tree[node] = !way[WayBits-1-level];
    end
    return tree;
  endfunction

  // Follow the tree to the victim
  function automatic btb_way_t tree_victim(tree_t tree);
    btb_way_t way;
    node_t node;
    way = '0;
    for (int level = 0; level < WayBits; level++) begin
      node = node_t'((1 << level) - 1 + (32'(way) >> (WayBits - level)));
      way[WayBits-1-level] = tree[node];
    end
    return way;
  endfunction

  // Follow the tree away from every victim bit to the most recently used way
  function automatic btb_way_t tree_mru(tree_t tree);
    btb_way_t way;
    node_t node;
    way = '0;
    for (int level = 0; level < WayBits; level++) begin
      node = node_t'((1 << level) - 1 + (32'(way) >> (WayBits - level)));
      way[WayBits-1-level] = !tree[node];
    end
    return way;
  endfunction

  // Flop state
  // Way prediction reads the valid bits and tree of the S1 set, and a training write picks its way
  // from those of its own set, each in the cycle of the access. A register-file copy would have to
  // be read a cycle ahead, with the next S1 start, which is selected at the end of the S1 loop
  // after the way-miss hold and the flush, and the training set is not known a cycle ahead. Both
  // therefore stay in flops.
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][Ways-1:0] valid_d;
  logic [Sets-1:0][TreeBits-1:0] plru_q;
  logic [Sets-1:0][TreeBits-1:0] plru_d;

  // Copies of the valid bits of the S2 set and of the reported set
  // Each copy is loaded from a read port and then follows the writes to its set, so the S2
  // compare and the training report need no read port of their own. The prediction touch reads
  // the flops, because the clock may be stopped in the S1 cycle of a filtered read.
  way_mask_t s2_valid_ways_q;
  way_mask_t report_valid_q;

  // S2 stage
  logic s2_valid_q;
  btb_tag_t s2_tag_q;
  upper_t s2_upper_q;
  ctx_id_t s2_ctx_q;
  btb_set_t s2_set_q;
  way_mask_t s2_read_ways_q;
  way_mask_t s2_other_ways_q;

  // Second S2 cycle of a way miss
  logic s2_again_q;
  logic kept_bypass_q;
  btb_way_t kept_bypass_way_q;
  btb_entry_t kept_bypass_entry_q;

  // Read reported to the training port
  logic report_q;
  logic report_join_q;
  btb_set_t report_set_q;

  // Training write bypassed into the prediction read of its set
  logic bypass_q;
  btb_way_t bypass_way_q;
  btb_entry_t bypass_entry_q;

  // Macro ports
  logic [Halves-1:0][Ways-1:0] sram_req;
  logic [Halves-1:0][Ways-1:0] sram_we;
  sram_row_t [Halves-1:0] sram_addr;
  btb_entry_t sram_wdata;
  btb_entry_t [Halves-1:0][Ways-1:0] sram_rdata;

  logic sweep_active;
  logic sweep_whole;
  logic sweep_read;
  logic sweep_check;
  btb_set_t rd_set;
  logic rd_fire;
  logic rd_compare;
  logic rd_claim;
  logic train_any;
  way_mask_t rd_valid_ways;
  logic rd_any_valid;
  btb_way_t rd_mru_way;
  btb_way_t rd_low_way;
  btb_way_t rd_pred_way;
  way_mask_t rd_unfiltered_ways;
  way_mask_t rd_filtered_ways;
  way_mask_t rd_read_ways;
  way_mask_t rd_other_ways;
  logic rd_launch;
  logic rd_complete;
  logic second_may;
  logic way_miss;
  logic upd_half;
  logic upd_same_set;
  logic upd_second_set;
  logic second_refuse;
  logic train_read;
  logic train_write;
  logic train_bypass;
  logic [Halves-1:0] pred_half_en;
  logic [Halves-1:0] second_half_en;
  logic [Halves-1:0] train_half_en;
  btb_entry_t [Halves-1:0][Ways-1:0] read_entry;
  logic [ReadCountBits-1:0] read_count;
  logic [Halves-1:0][Ways-1:0] sweep_hit;

  btb_entry_t [Ways-1:0] s2_entry;
  btb_entry_t [Ways-1:0] s2_kept;
  btb_entry_t [Ways-1:0] s2_cmp_entry;
  way_mask_t s2_cmp_ways;
  logic s2_cmp_valid;
  btb_entry_t [Ways-1:0] report_row;
  way_mask_t report_fresh;
  way_mask_t s2_valid_ways;
  way_mask_t s2_way_hit;
  way_mask_t s2_way_sel;
  btb_way_t s2_hit_way;
  logic s2_hit;
  blk_desc_t s2_hit_desc;
  blk_desc_t s2_desc;
  logic pred_touch;
  btb_set_t pred_touch_set;
  tree_t pred_tree;

  way_mask_t upd_valid_ways;
  tree_t upd_stored_tree;
  tree_t upd_tree;
  tree_t upd_next_tree;
  tree_t rd_tree;
  tree_t touch_tree;
  logic free_found;
  btb_way_t free_way;
  btb_way_t write_way;

  // Hold prediction and training during a sweep
  // A context sweep reads a row of both halves in phase 0 and clears the matching valid bits in
  // phase 1, while a reset or flush sweep writes zeros.
  assign sweep_active = sweep_i.valid && sweep_i.mask.btb;
  assign sweep_whole = sweep_active && !sweep_i.ctx_only;
  assign sweep_read = sweep_active && sweep_i.ctx_only && !sweep_i.phase;
  assign sweep_check = sweep_active && sweep_i.ctx_only && sweep_i.phase;

  // Launch the S1 read
  assign rd_set = btb_set_of(rd_pc_i);
  assign rd_fire = rd_valid_i && enable_i && !sweep_active;
  assign rd_compare = rd_fire && !rd_filtered_i;

  // Predict the way from the valid bits and tree at the start of the S1 cycle
  // The choice needs only flops and the set hash, so it settles in parallel with rd_valid_i and
  // leaves the macro enables one multiplexer behind the S1 fire.
  assign rd_any_valid = |rd_valid_ways;
  assign rd_mru_way = tree_mru(rd_tree);

  always_comb begin
    rd_low_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (rd_valid_ways[w]) begin
        rd_low_way = btb_way_t'(w);
      end
    end
  end

  assign rd_pred_way = rd_valid_ways[rd_mru_way] ? rd_mru_way : rd_low_way;

  // A micro-BTB hit predicts the way it was copied from, which inclusion keeps valid and holding
  // the block's tag, so a filtered read never makes a second read.
  always_comb begin
    if (!waypred_i) begin
      rd_unfiltered_ways = '1;
      rd_filtered_ways   = '1;
      rd_other_ways      = '0;
    end else if (!rd_any_valid) begin
      rd_unfiltered_ways = '0;
      rd_filtered_ways   = '0;
      rd_other_ways      = '0;
    end else begin
      rd_unfiltered_ways = way_mask_t'(1) << rd_pred_way;
      rd_filtered_ways   = way_mask_t'(1) << rd_way_i;
      rd_other_ways      = rd_valid_ways & ~rd_unfiltered_ways;
    end
  end

  assign rd_read_ways = rd_filtered_i ? rd_filtered_ways : rd_unfiltered_ways;

  // Skip the read of an empty set and report only a read that covers every valid way
  // A filtered read takes no part in arbitration. While CTRL.FILTER is clear it is made only in a
  // cycle in which the BTB grants no training access, so it never meets a training write.
  assign rd_launch = rd_fire && rd_read_ways != '0;
  assign rd_complete = rd_other_ways == '0;

  // Make the second read of a way miss
  // The half is reserved for it from the flops alone, so the tag compare stays off the grant.
  assign second_may = s2_valid_q && s2_other_ways_q != '0;
  assign way_miss = second_may && !s2_hit && enable_i && !sweep_active;
  assign way_hold_o = way_miss;

  // Compare the training set with the sets of both reads
  assign upd_half = upd_req_i.set[BtbSetBits-1];
  assign upd_same_set = upd_req_i.write && upd_req_i.set == rd_set;
  assign upd_second_set = upd_req_i.write && upd_req_i.set == s2_set_q;
  assign second_refuse = second_may && upd_half == s2_set_q[BtbSetBits-1] && !upd_second_set;

  // Prepare every outcome of the S1 read
  // The S1 valid comes from the flush select of ol_ftq late in the cycle. Arbitration and the
  // macro ports are therefore formed for no read, a compared read and a filtered read, and the
  // filtered flag and then the S1 valid only pick one.
  localparam int unsigned ReadNone = 0;
  localparam int unsigned ReadCompared = 1;
  localparam int unsigned ReadFiltered = 2;

  read_outcome_t [2:0] outcome;
  read_outcome_t compared_outcome;
  read_outcome_t filtered_outcome;
  read_outcome_t picked;
  logic read_ready;
  logic filtered_ready;

  for (genvar o = 0; o < 3; o++) begin : gen_outcome
    way_mask_t read_ways;
    logic refuse;

    assign read_ways = o == ReadFiltered ? rd_filtered_ways : rd_unfiltered_ways;

    always_comb begin
      outcome[o] = '0;

      // Grant training outside the halves read by prediction, or a write to the set they read
      outcome[o].claim = o == ReadCompared;
      refuse = outcome[o].claim && upd_half == rd_set[BtbSetBits-1] && !upd_same_set;
      outcome[o].gnt = !sweep_active && !refuse && !second_refuse;
      outcome[o].train_read = upd_req_i.valid && !upd_req_i.write && outcome[o].gnt;
      outcome[o].train_write = upd_req_i.valid && upd_req_i.write && outcome[o].gnt;
      outcome[o].train_bypass = outcome[o].train_write &&
          ((outcome[o].claim && upd_same_set) || (way_miss && upd_second_set));

      // Drive the macro ports
      // A write to the set that prediction reads takes its way macro, and the other enabled ways
      // still read.
      for (int h = 0; h < Halves; h++) begin
        outcome[o].pred_half_en[h]  = o != ReadNone && rd_set[BtbSetBits-1] == 1'(h);
        outcome[o].train_half_en[h] = upd_req_i.valid && outcome[o].gnt && upd_half == 1'(h);
        if (sweep_active) begin
          outcome[o].addr[h] = sweep_i.row;
        end else if (outcome[o].pred_half_en[h]) begin
          outcome[o].addr[h] = rd_set[SramRowBits-1:0];
        end else if (second_may && s2_set_q[BtbSetBits-1] == 1'(h)) begin
          outcome[o].addr[h] = s2_set_q[SramRowBits-1:0];
        end else begin
          outcome[o].addr[h] = upd_req_i.set[SramRowBits-1:0];
        end
        for (int w = 0; w < Ways; w++) begin
          outcome[o].we[h][w] = sweep_whole ||
              (outcome[o].train_half_en[h] && upd_req_i.write && write_way == btb_way_t'(w));
          outcome[o].req[h][w] = outcome[o].we[h][w] || sweep_read ||
              (outcome[o].pred_half_en[h] && read_ways[w]) ||
              (second_half_en[h] && s2_other_ways_q[w]) ||
              (outcome[o].train_half_en[h] && !upd_req_i.write);
        end
      end

      // Count macro reads
      if (!sweep_active) begin
        for (int h = 0; h < Halves; h++) begin
          for (int w = 0; w < Ways; w++) begin
            outcome[o].read_count += ReadCountBits'(outcome[o].req[h][w] && !outcome[o].we[h][w]);
          end
        end
      end
    end
  end

  // Pick the outcome
  // A compared read needs an enabled, non-empty set, and a filtered read in addition a clear
  // CTRL.FILTER and no training access granted beside it.
  assign read_ready = enable_i && !sweep_active && (!waypred_i || rd_any_valid);
  assign filtered_ready = read_ready && !filter_i && !(upd_req_i.valid && outcome[ReadNone].gnt);
  assign compared_outcome = read_ready ? outcome[ReadCompared] : outcome[ReadNone];
  assign filtered_outcome = filtered_ready ? outcome[ReadFiltered] : outcome[ReadNone];

  always_comb begin
    if (!rd_valid_i) begin
      picked = outcome[ReadNone];
    end else if (rd_filtered_i) begin
      picked = filtered_outcome;
    end else begin
      picked = compared_outcome;
    end
  end

  assign rd_claim = picked.claim;
  assign upd_rsp_o.gnt = picked.gnt;
  assign train_read = picked.train_read;
  assign train_write = picked.train_write;
  assign train_any = train_read || train_write;
  assign train_bypass = picked.train_bypass;
  assign pred_half_en = picked.pred_half_en;
  assign train_half_en = picked.train_half_en;
  assign sram_req = picked.req;
  assign sram_we = picked.we;
  assign sram_addr = picked.addr;
  assign read_count = picked.read_count;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      second_half_en[h] = way_miss && s2_set_q[BtbSetBits-1] == 1'(h);
    end
  end

  assign sram_wdata = sweep_whole ? '0 : upd_req_i.entry;

  // Way macros, one per way and half
  for (genvar h = 0; h < Halves; h++) begin : gen_half
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      ol_sram_sp #(
          .Depth(Rows),
          .Width(EntryBits)
      ) u_sram (
          .clk_i  (clk_gated),
          .req_i  (sram_req[h][w]),
          .we_i   (sram_we[h][w]),
          .addr_i (sram_addr[h]),
          .wdata_i(sram_wdata),
          .rdata_o(sram_rdata[h][w])
      );
    end
  end

  // Register the S1 read that S2 compares
  // A filtered read is neither compared nor able to make a second read, so it leaves the stage
  // empty and reserves no half.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_tag_q <= '0;
      s2_upper_q <= '0;
      s2_ctx_q <= '0;
      s2_set_q <= '0;
      s2_read_ways_q <= '0;
      s2_other_ways_q <= '0;
    end else begin
      s2_valid_q <= rd_compare;
      if (rd_compare) begin
        s2_tag_q <= btb_tag_of(rd_pc_i);
        s2_upper_q <= rd_pc_i[VaddrBits-1:OffsetBits+1];
        s2_ctx_q <= rd_ctx_i;
        s2_set_q <= rd_set;
        s2_read_ways_q <= rd_unfiltered_ways;
        s2_other_ways_q <= rd_other_ways;
      end
    end
  end

  // Keep the first read for the second S2 cycle
  // A macro that the second read leaves alone holds its first read, as ol_sram_sp keeps its output
  // until its next read, and a write leaves it too. Only a training write bypassed into the first
  // read is kept here. A flush of the block in its first S2 cycle ends the way miss, and the read
  // still counts.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_again_q <= 1'b0;
      kept_bypass_q <= 1'b0;
      kept_bypass_way_q <= '0;
      kept_bypass_entry_q <= '0;
    end else begin
      s2_again_q <= way_miss && !hold_cancel_i;
      if (way_miss) begin
        kept_bypass_q <= bypass_q && report_set_q[BtbSetBits-1] == s2_set_q[BtbSetBits-1];
        kept_bypass_way_q <= bypass_way_q;
        kept_bypass_entry_q <= bypass_entry_q;
      end
    end
  end

  // Substitute the way written in the read cycle
  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int w = 0; w < Ways; w++) begin
        read_entry[h][w] = sram_rdata[h][w];
        if (bypass_q && bypass_way_q == btb_way_t'(w) && report_set_q[BtbSetBits-1] == 1'(h)) begin
          read_entry[h][w] = bypass_entry_q;
        end
      end
    end
  end

  // Join the second read to the kept first read
  // Each way takes the data of the read that covered it, so the predicted way keeps its first
  // read even when a training write lands on it during the second read.
  assign s2_cmp_valid = s2_valid_q || s2_again_q;
  assign s2_cmp_ways  = s2_again_q ? (s2_read_ways_q | s2_other_ways_q) : s2_read_ways_q;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s2_kept[w] = sram_rdata[s2_set_q[BtbSetBits-1]][w];
      if (kept_bypass_q && kept_bypass_way_q == btb_way_t'(w)) begin
        s2_kept[w] = kept_bypass_entry_q;
      end
      s2_cmp_entry[w] = (s2_again_q && !s2_other_ways_q[w]) ? s2_kept[w] : s2_entry[w];
    end
  end

  // Compare the ways read for the S2 set
  assign s2_valid_ways = s2_valid_ways_q;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      s2_way_hit[w] = s2_cmp_valid && s2_cmp_ways[w] && s2_valid_ways[w] &&
          s2_cmp_entry[w].tag == s2_tag_q && s2_cmp_entry[w].ctx == s2_ctx_q;
    end
  end

  // Take the lowest hit way
  always_comb begin
    s2_way_sel = '0;
    s2_hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (s2_way_hit[w]) begin
        s2_way_sel = way_mask_t'(1) << w;
        s2_hit_way = btb_way_t'(w);
      end
    end
  end

  assign s2_hit   = |s2_way_hit;

  // Take the read half
  assign s2_entry = read_entry[s2_set_q[BtbSetBits-1]];

  // Expand the hit way, and keep the region table
  ol_btb_region #(
      .Cfg(Cfg)
  ) u_region (
      .clk_i         (clk_gated),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .reclaim_i     (reclaim_i),
      .reclaim_ctx_i (reclaim_ctx_i),
      .write_i       (train_write && upd_req_i.region_write),
      .write_idx_i   (upd_req_i.region_idx),
      .write_entry_i (upd_req_i.region_entry),
      .lookup_upper_i(region_upper_i),
      .lookup_ctx_i  (region_ctx_i),
      .lookup_hit_o  (region_hit_o),
      .lookup_idx_o  (region_idx_o),
      .entry_i       (s2_cmp_entry),
      .way_sel_i     (s2_way_sel),
      .ctx_i         (s2_ctx_q),
      .near_upper_i  (s2_upper_q),
      .desc_o        (s2_hit_desc)
  );

  always_comb begin
    s2_desc = s2_hit_desc;
    if (!s2_hit) begin
      s2_desc.len = blk_len_t'(BlockParcels);
    end
  end

  assign rsp_o.hit = s2_hit;
  assign rsp_o.way = s2_hit_way;
  assign rsp_o.set = s2_set_q;
  assign rsp_o.desc = s2_desc;

  // Touch the S2 hit way, or the way of a filtered micro-BTB hit
  assign pred_touch = s2_hit || touch_valid_i;
  assign pred_touch_set = touch_valid_i ? touch_set_i : s2_set_q;
  assign pred_tree = tree_touch(touch_tree, touch_valid_i ? touch_way_i : s2_hit_way);

  // Choose the training write way after the prediction touch
  assign upd_tree = (pred_touch && pred_touch_set == upd_req_i.set) ? pred_tree : upd_stored_tree;

  always_comb begin
    free_found = 1'b0;
    free_way   = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!upd_valid_ways[w]) begin
        free_found = 1'b1;
        free_way   = btb_way_t'(w);
      end
    end
  end

  always_comb begin
    if (!upd_req_i.alloc) begin
      write_way = upd_req_i.way;
    end else if (free_found) begin
      write_way = free_way;
    end else begin
      write_way = tree_victim(upd_tree);
    end
  end

  // Find the swept ways of the reclaimed ID
  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      for (int w = 0; w < Ways; w++) begin
        sweep_hit[h][w] = sweep_check && sram_rdata[h][w].ctx == sweep_i.ctx;
      end
    end
  end

  // Decode the sets read and written
  logic [Sets-1:0] rd_sets;
  logic [Sets-1:0] upd_sets;
  logic [Sets-1:0] touch_sets;
  logic [Sets-1:0] train_sets;
  logic [Rows-1:0] sweep_rows;
  way_mask_t write_ways;

  assign rd_sets = Sets'(1) << rd_set;
  assign upd_sets = Sets'(1) << upd_req_i.set;
  assign touch_sets = Sets'(1) << pred_touch_set;
  assign train_sets = train_write ? upd_sets : '0;
  assign sweep_rows = Rows'(1) << sweep_i.row;
  assign write_ways = way_mask_t'(1) << write_way;
  assign upd_next_tree = tree_touch(upd_tree, write_way);

  // Update valid bits and trees
  // A training write sets one valid bit and a sweep clears those of the swept ways, never in the
  // same cycle. A training write replaces the tree after the prediction touch of its set.
  logic [Ways-1:0][Sets-1:0] valid_column;
  logic [TreeBits-1:0][Sets-1:0] plru_column;
  logic [Sets-1:0] tree_train;
  logic [Sets-1:0] tree_touch_only;
  logic [Sets-1:0] tree_keep;

  for (genvar h = 0; h < Halves; h++) begin : gen_state_half
    for (genvar row = 0; row < Rows; row++) begin : gen_state_row
      localparam int unsigned Set = h * Rows + row;

      assign tree_train[Set] = train_sets[Set];
      assign tree_touch_only[Set] = pred_touch && touch_sets[Set] && !train_sets[Set];
      assign tree_keep[Set] = !tree_train[Set] && !tree_touch_only[Set];

      for (genvar w = 0; w < Ways; w++) begin : gen_valid
        assign valid_column[w][Set] = valid_q[Set][w];
        assign valid_d[Set][w] = (valid_q[Set][w] && !(sweep_rows[row] && sweep_hit[h][w])) ||
            (train_sets[Set] && write_ways[w]);
      end

      for (genvar b = 0; b < TreeBits; b++) begin : gen_tree
        assign plru_column[b][Set] = plru_q[Set][b];
        assign plru_d[Set][b] = (tree_train[Set] && upd_next_tree[b]) ||
            (tree_touch_only[Set] && pred_tree[b]) || (tree_keep[Set] && plru_q[Set][b]);
      end
    end
  end

  // Read the S1 set, the touched set and the training set
  // Each read port is an AND-OR of the decoded set, which is smaller than a multiplexer tree.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      rd_valid_ways[w]  = |(valid_column[w] & rd_sets);
      upd_valid_ways[w] = |(valid_column[w] & upd_sets);
    end
    for (int b = 0; b < TreeBits; b++) begin
      rd_tree[b] = |(plru_column[b] & rd_sets);
      touch_tree[b] = |(plru_column[b] & touch_sets);
      upd_stored_tree[b] = |(plru_column[b] & upd_sets);
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      valid_q <= valid_d;
      plru_q  <= plru_d;
    end
  end

  // Follow the writes of this cycle in the copies
  // Each copy takes the same writes as its set in the flops, in the same order. The copy of every
  // candidate set is formed before the late grant and read selects pick one, and the training
  // write is applied last, because its grant follows the S1 valid.
  function automatic way_mask_t valid_after(way_mask_t bits, btb_set_t set, logic train,
                                            way_mask_t written, logic [Rows-1:0] swept_rows,
                                            way_mask_t [Halves-1:0] swept, logic clear);
    way_mask_t next;
    next = bits;
    if (swept_rows[set[SramRowBits-1:0]]) begin
      next = next & ~swept[set[BtbSetBits-1]];
    end
    if (train && upd_req_i.set == set) begin
      next = next | written;
    end
    return clear ? '0 : next;
  endfunction

  // Load and update the copies
  way_mask_t read_valid_next;
  way_mask_t second_valid_next;
  way_mask_t train_valid_next;
  way_mask_t report_valid_next;

  assign read_valid_next = valid_after(
      rd_valid_ways, rd_set, train_write, write_ways, sweep_rows, sweep_hit, clear_i
  );
  assign second_valid_next = valid_after(
      s2_valid_ways_q, s2_set_q, train_write, write_ways, sweep_rows, sweep_hit, clear_i
  );
  assign train_valid_next = valid_after(
      upd_valid_ways, upd_req_i.set, train_write, write_ways, sweep_rows, sweep_hit, clear_i
  );
  assign report_valid_next = valid_after(
      report_valid_q, report_set_q, train_write, write_ways, sweep_rows, sweep_hit, clear_i
  );

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_ways_q <= '0;
      report_valid_q  <= '0;
    end else begin
      s2_valid_ways_q <= rd_compare ? read_valid_next : second_valid_next;
      if (train_read) begin
        report_valid_q <= train_valid_next;
      end else if (rd_claim) begin
        report_valid_q <= read_valid_next;
      end else if (way_miss) begin
        report_valid_q <= second_valid_next;
      end else begin
        report_valid_q <= report_valid_next;
      end
    end
  end

  // Report training reads and prediction reads of whole rows, a training read ahead of a
  // prediction read of the other half
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q       <= 1'b0;
      report_join_q  <= 1'b0;
      report_set_q   <= '0;
      bypass_q       <= 1'b0;
      bypass_way_q   <= '0;
      bypass_entry_q <= '0;
    end else begin
      report_q <= train_read || (rd_claim && rd_complete) || way_miss;
      report_join_q <= !train_read && way_miss;
      if (train_read) begin
        report_set_q <= upd_req_i.set;
      end else if (rd_claim) begin
        report_set_q <= rd_set;
      end else if (way_miss) begin
        report_set_q <= s2_set_q;
      end
      bypass_q <= train_bypass;
      if (train_bypass) begin
        bypass_way_q   <= write_way;
        bypass_entry_q <= upd_req_i.entry;
      end
    end
  end

  // Return the joined row of a second read with the kept ways and a write of the read cycle
  assign report_fresh = s2_other_ways_q | (bypass_q ? way_mask_t'(1) << bypass_way_q : '0);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      report_row[w] = read_entry[report_set_q[BtbSetBits-1]][w];
      if (report_join_q && !report_fresh[w]) begin
        report_row[w] = s2_kept[w];
      end
    end
  end

  assign upd_rsp_o.rdata_valid = report_q;
  assign upd_rsp_o.rdata_set = report_set_q;
  assign upd_rsp_o.rdata = report_row;
  assign upd_rsp_o.rvalid = report_valid_q;

  // Report the write
  assign region_write_o = train_write && upd_req_i.region_write;
  assign wr_valid_o = train_write;

  // Register the written way and the counts, so that the grant and the allocation stay inside
  // the unit. They run on the free clock, because the trace and the counters take them in every
  // cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_way_o <= '0;
      read_count_o <= '0;
      write_o <= 1'b0;
    end else begin
      wr_way_o <= write_way;
      read_count_o <= read_count;
      write_o <= train_write;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  RefusedRequestClocked_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_req_i.valid && !upd_rsp_o.gnt |-> clk_en_i || pred_access || access_q);
  NoGrantOnPredHalf_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_claim && upd_req_i.valid && upd_rsp_o.gnt && !upd_same_set |->
      upd_half != rd_set[BtbSetBits-1]);

  NoGrantOnSecondHalf_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      second_may && upd_req_i.valid && upd_rsp_o.gnt && !upd_second_set |->
      upd_half != s2_set_q[BtbSetBits-1]);

  SharedHalfIsBypass_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      ((pred_half_en | second_half_en) & train_half_en) != '0 |-> train_bypass);

  BypassServesRead_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      train_bypass |=> (s2_valid_q || report_join_q) && s2_entry[$past(
      write_way
  )] == $past(
      upd_req_i.entry
  ));

  SweepHolds_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      sweep_active |-> !rd_fire && !upd_rsp_o.gnt);

  ReadDataNextCycle_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      train_read |=> upd_rsp_o.rdata_valid && upd_rsp_o.rdata_set == $past(
      upd_req_i.set
  ));

  PredReadReported_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_claim && rd_complete && !train_read |=>
      upd_rsp_o.rdata_valid && upd_rsp_o.rdata_set == s2_set_q);

  SecondReadReported_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      way_miss && !train_read |=> upd_rsp_o.rdata_valid && report_join_q &&
      upd_rsp_o.rdata_set == s2_set_q);

  ReadDataOnlyAfterRead_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) upd_rsp_o.rdata_valid |-> $past(
      train_read || rd_claim || way_miss
  ));

  SweepNoWrite_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      sweep_active && sweep_i.ctx_only |-> sram_we == '0);

  SweepClearsId_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      sweep_check && !clear_i |=> (valid_q[{1'b0, $past(
      sweep_i.row
  )}] & $past(
      sweep_hit[0]
  )) == '0 && (valid_q[{1'b1, $past(
      sweep_i.row
  )}] & $past(
      sweep_hit[1]
  )) == '0);

  CopiesMatchState_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      s2_valid_ways_q == valid_q[s2_set_q] && report_valid_q == valid_q[report_set_q]);

  TouchWithoutRead_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) touch_valid_i |-> !s2_valid_q);

  OneHitWayUsed_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) $onehot0(s2_way_sel));

  HitWayIsHit_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) s2_hit |-> s2_way_hit[s2_hit_way]);

  AllocFreeFirst_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      train_write && upd_req_i.alloc && free_found |-> !upd_valid_ways[write_way]);

  OneWayWritten_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) !sweep_whole |-> $onehot0(sram_we));

  WriteSetsValid_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) train_write && !clear_i |=> valid_q[$past(
      upd_req_i.set
  )][$past(
      write_way
  )]);

  SlotOrder_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rsp_o.desc.slot[1].valid |-> rsp_o.desc.slot[0].valid);

  PredictedWayIsValid_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) rd_launch && waypred_i |-> $onehot(
      rd_read_ways
  ) && (rd_read_ways & rd_valid_ways) != '0);

  HoldStopsS1_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) way_hold_o |-> !rd_valid_i);

  SecondReadOfOtherWays_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      way_miss |-> (s2_other_ways_q & s2_read_ways_q) == '0 && !rsp_o.hit);

  SecondCycleAfterMiss_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) s2_again_q |-> $past(
      way_miss
  ) && !s2_valid_q);

  OneReadPerHalf_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni) (pred_half_en & second_half_en) == '0);

  // Filtered reads
  FilteredWayPredicted_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_launch && rd_filtered_i && waypred_i |-> rd_read_ways == way_mask_t'(1) << rd_way_i);

  FilteredWayValid_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_fire && rd_filtered_i |-> rd_valid_ways[rd_way_i]);

  FilteredYields_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_fire && rd_filtered_i && !second_may |-> upd_rsp_o.gnt);

  FilteredSkipped_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_fire && rd_filtered_i && (filter_i || train_any) |-> pred_half_en == '0);

  FilteredMadeWhenFree_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_launch && rd_filtered_i && !filter_i && !train_any |-> pred_half_en != '0);

  FilteredNotReported_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_fire && rd_filtered_i && !train_read |=> !upd_rsp_o.rdata_valid);

  FilteredNoSecondRead_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      rd_fire && rd_filtered_i |=> !second_may && !way_miss && !rsp_o.hit);

  MissIsEmpty_A :
  assert property (@(posedge clk_gated) disable iff (!rst_ni)
      !rsp_o.hit |-> rsp_o.desc.len == blk_len_t'(BlockParcels) && rsp_o.desc.slot == '0);
`endif

endmodule
