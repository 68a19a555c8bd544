// BTB region table and target expansion

module ol_btb_region
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Region invalidation of a reclaimed context ID
    input logic    reclaim_i,
    input ctx_id_t reclaim_ctx_i,

    // Region write of a training write
    input logic          write_i,
    input region_idx_t   write_idx_i,
    input region_entry_t write_entry_i,

    // Region lookup for the training write
    input  upper_t      lookup_upper_i,
    input  ctx_id_t     lookup_ctx_i,
    output logic        lookup_hit_o,
    output region_idx_t lookup_idx_o,

    // Expansion of the hit way
    input  btb_entry_t [BtbWays-1:0] entry_i,
    input  logic       [BtbWays-1:0] way_sel_i,
    input  ctx_id_t                  ctx_i,
    input  upper_t                   near_upper_i,
    output blk_desc_t                desc_o
);

  localparam int unsigned Regions = Cfg.region_entries;
  localparam int unsigned Ways = Cfg.btb_ways;

  // Check the build
  if (Regions != RegionEntries || Ways != BtbWays) begin : gen_size_check
    $error("ol_btb_region needs the package region and way counts");
  end

  // Keep slot 1 valid only behind a valid slot 0
  function automatic blk_desc_t desc_pack(blk_len_t len, slot_info_t [1:0] slot);
    blk_desc_t desc;
    desc.len  = len;
    desc.slot = '0;
    if (slot[0].valid) begin
      desc.slot[0] = slot[0];
      if (slot[1].valid) begin
        desc.slot[1] = slot[1];
      end
    end else if (slot[1].valid) begin
      desc.slot[0] = slot[1];
    end
    return desc;
  endfunction

  region_entry_t [Regions-1:0] region_q;
  logic [Regions-1:0] region_live_q;
  region_idx_t region_ptr_q;

  // Write the region table
  // Reset and a flush leave every entry live with zero upper bits and ID 0. Only a reclaim marks
  // entries dead, and a dead entry stays unused until a training write takes it again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q      <= '0;
      region_live_q <= '1;
      region_ptr_q  <= '0;
    end else if (clear_i) begin
      region_q      <= '0;
      region_live_q <= '1;
      region_ptr_q  <= '0;
    end else begin
      if (reclaim_i) begin
        for (int r = 0; r < Regions; r++) begin
          if (region_q[r].ctx == reclaim_ctx_i) begin
            region_live_q[r] <= 1'b0;
          end
        end
      end
      if (write_i) begin
        region_q[write_idx_i] <= write_entry_i;
        region_live_q[write_idx_i] <= 1'b1;
        if (write_idx_i == region_ptr_q) begin
          region_ptr_q <= region_ptr_q + region_idx_t'(1);
        end
      end
    end
  end

  // Look up the region of a training write
  logic [Regions-1:0] region_match;

  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      region_match[r] = region_live_q[r] && region_q[r].upper == lookup_upper_i &&
          region_q[r].ctx == lookup_ctx_i;
    end
  end

  always_comb begin
    lookup_idx_o = region_ptr_q;
    for (int r = Regions - 1; r >= 0; r--) begin
      if (region_match[r]) begin
        lookup_idx_o = region_idx_t'(r);
      end
    end
  end

  assign lookup_hit_o = |region_match;

  // Find the regions that a slot of the S2 context may use
  // A hit way holds the S2 context ID, so its far slots need a live region of that ID.
  logic [Regions-1:0] region_usable;

  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      region_usable[r] = region_live_q[r] && region_q[r].ctx == ctx_i;
    end
  end

  // Check the slots of every way in parallel with the tag compare
  logic [Ways-1:0][1:0] way_slot_valid;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      for (int s = 0; s < 2; s++) begin
        way_slot_valid[w][s] = entry_i[w].slot[s].valid &&
            (!entry_i[w].slot[s].far_target || region_usable[entry_i[w].slot[s].region]);
      end
    end
  end

  // Select the hit way, then expand its targets
  // Only the upper target bits of a far slot wait for the way select, to keep one region read per
  // slot instead of one per way.
  btb_entry_t hit_entry;
  logic [1:0] hit_slot_valid;
  slot_info_t [1:0] hit_slot;

  always_comb begin
    hit_entry = '0;
    hit_slot_valid = '0;
    for (int w = 0; w < Ways; w++) begin
      hit_entry = hit_entry | ({$bits(btb_entry_t) {way_sel_i[w]}} & entry_i[w]);
      hit_slot_valid = hit_slot_valid | ({2{way_sel_i[w]}} & way_slot_valid[w]);
    end
    for (int s = 0; s < 2; s++) begin
      hit_slot[s].valid = hit_slot_valid[s];
      hit_slot[s].pos = hit_entry.slot[s].pos;
      hit_slot[s].kind = hit_entry.slot[s].kind;
      hit_slot[s].rvc = hit_entry.slot[s].rvc;
      hit_slot[s].target = {
        hit_entry.slot[s].far_target ? region_q[hit_entry.slot[s].region].upper : near_upper_i,
        hit_entry.slot[s].offset
      };
    end
  end

  assign desc_o = desc_pack(hit_entry.len, hit_slot);

  // Assertions

`ifndef SYNTHESIS
  WriteMakesLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && !clear_i |=> region_live_q[$past(
      write_idx_i
  )]);

  ExpandedSlotOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_o.slot[1].valid |-> desc_o.slot[0].valid);

  OneWayExpanded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_sel_i));
`endif

endmodule
