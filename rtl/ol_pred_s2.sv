// Prediction stage S2

module ol_pred_s2
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input ol_enable_t enable_i,
    input logic       flush_valid_i,

    // Block from S1, loaded even when a flush of this cycle drops it
    input logic         s1_load_i,
    input ol_s2_stage_t s1_block_i,

    // Array results
    input ol_btb_rsp_t btb_rsp_i,
    input logic        btb_way_hold_i,
    input ol_dir_rsp_t dir_rsp_i,

    // Recorded description of a replayed block
    output lpbuf_blk_t replay_index_o,
    input  blk_desc_t  replay_desc_i,

    // BTB writes seen by the blocks in S1 and S2
    input logic     btb_wr_valid_i,
    input btb_set_t btb_wr_set_i,
    input logic     btb_region_write_i,

    // Pseudo-LRU touch of a filtered hit
    output logic     btb_touch_valid_o,
    output btb_set_t btb_touch_set_o,
    output btb_way_t btb_touch_way_o,

    // Loop, corrector and indirect launches
    output logic     loop_rd_valid_o,
    output pc_t      loop_rd_pc_o,
    output logic     sc_rd_valid_o,
    output logic     sc_rd_filtered_o,
    output pc_t      sc_rd_pc_o,
    output logic     itt_rd_valid_o,
    output logic     itt_rd_filtered_o,
    output pc_t      itt_rd_pc_o,
    output ol_ckpt_t itt_rd_ckpt_o,
    output ctx_id_t  itt_rd_ctx_o,

    // Stage state
    output logic         valid_o,
    output ftq_id_t      id_o,
    output ol_s1_ras_t   ras_o,
    output logic         way_hold_o,
    output logic         s3_valid_o,
    output ol_s3_stage_t s3_o,

    // S1 next address against the S3 block's fall-through and slot targets
    output logic       s3_fall_same_o,
    output logic [1:0] s3_target_same_o
);

  localparam blk_len_t FullLen = blk_len_t'(Cfg.block_parcels);
  localparam blk_desc_t MissDesc = '{len: FullLen, slot: '0};

  logic valid_q;
  logic second_q;
  logic written_q;
  logic s3_valid_q;
  ol_s2_stage_t s2_q;
  ol_dir_rsp_t dir_hold_q;
  ol_s3_stage_t s3_q;
  ol_s3_stage_t s3_d;

  logic hold;
  logic last;
  logic s1_written;
  logic s2_written;

  // Register the block at S1
  always_ff @(posedge clk_i) begin
    if (s1_load_i) begin
      s2_q <= s1_block_i;
    end
  end

  // Stay a second cycle on a way miss
  // A flush in the first cycle removes the block and so ends the hold.
  assign hold = valid_q && btb_way_hold_i;
  assign last = valid_q && !btb_way_hold_i;

  // Note BTB writes that make the block's copy unfit for the micro-BTB
  // A write to the set can leave a filtered block with a stale description, and a region write can
  // change the expansion of any far slot after it was read.
  assign s1_written = btb_region_write_i || (btb_wr_valid_i && btb_wr_set_i == btb_set_of(
      s1_block_i.start
  ));
  assign s2_written = written_q || btb_region_write_i ||
      (btb_wr_valid_i && btb_wr_set_i == btb_set_of(
      s2_q.start
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      second_q   <= 1'b0;
      written_q  <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      valid_q    <= (s1_load_i || hold) && !flush_valid_i;
      second_q   <= hold && !flush_valid_i;
      s3_valid_q <= last && !flush_valid_i;
      if (s1_load_i) begin
        written_q <= s1_written;
      end else if (valid_q) begin
        written_q <= s2_written;
      end
    end
  end

  // Keep the direction read across a way miss
  // Training may use the macros while the block waits, so their outputs are not held.
  ol_dir_rsp_t dir_rsp;

  always_ff @(posedge clk_i) begin
    if (hold) begin
      dir_hold_q <= dir_rsp_i;
    end
  end

  assign dir_rsp = second_q ? dir_hold_q : dir_rsp_i;

  // Take the description from the recording, the micro-BTB copy, the BTB hit or the miss description
  logic s2_btb_hit;
  btb_set_t s2_set;
  btb_way_t s2_way;
  blk_desc_t s2_desc;
  logic [1:0] s2_cond;
  logic [1:0] s2_indirect;
  logic [1:0] s2_low_conf;

  assign s2_btb_hit = s2_q.filtered || (s2_q.btb_read && btb_rsp_i.hit);
  assign s2_set = s2_q.replay ? '0 : s2_q.filtered ? s2_q.ubtb_set : btb_rsp_i.set;
  assign s2_way = s2_q.replay ? '0 : s2_q.filtered ? s2_q.ubtb_way : btb_rsp_i.way;
  assign replay_index_o = s2_q.replay_index;

  always_comb begin
    if (s2_q.replay) begin
      s2_desc = replay_desc_i;
    end else if (s2_q.filtered) begin
      s2_desc = s2_q.ubtb_desc;
    end else if (s2_btb_hit) begin
      s2_desc = btb_rsp_i.desc;
    end else begin
      s2_desc = MissDesc;
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      s2_cond[s] = s2_desc.slot[s].valid && s2_desc.slot[s].kind == BR_COND;
      s2_indirect[s] = s2_desc.slot[s].valid && is_indirect(s2_desc.slot[s].kind);
      s2_low_conf[s] = s2_q.dir_read && dir_rsp.pick[s].low_conf;
    end
  end

  // Touch the copied way as the BTB read would have
  assign btb_touch_valid_o = valid_q && s2_q.filtered;
  assign btb_touch_set_o   = s2_q.ubtb_set;
  assign btb_touch_way_o   = s2_q.ubtb_way;

  // Launch the loop, corrector and indirect reads in the last S2 cycle
  // A read whose result this block cannot use is filtered. The corrector and indirect reads are
  // offered all the same, and CTRL.FILTER only decides here whether the loop search is made.
  logic dir_claim;
  logic loop_useful;

  assign dir_claim = s2_q.dir_read || s2_q.dir_filtered;
  assign loop_useful = s2_cond != 2'b00;

  assign loop_rd_valid_o = last && enable_i.loop && (!enable_i.filter || loop_useful);
  assign loop_rd_pc_o = s2_q.start;

  assign sc_rd_valid_o = last && enable_i.sc && dir_claim;
  assign sc_rd_filtered_o = (s2_cond & s2_low_conf) == 2'b00;
  assign sc_rd_pc_o = s2_q.start;

  assign itt_rd_valid_o = last && enable_i.ittage && !s2_q.replay;
  assign itt_rd_filtered_o = s2_indirect == 2'b00;
  assign itt_rd_pc_o = s2_q.start;
  assign itt_rd_ckpt_o = s2_q.ckpt;
  assign itt_rd_ctx_o = s2_q.ctx;

  // Register the array results at the end of S2
  always_comb begin
    s3_d.id          = s2_q.id;
    s3_d.start       = s2_q.start;
    s3_d.ctx         = s2_q.ctx;
    s3_d.s1          = s2_q.s1;
    s3_d.s1_ras      = s2_q.s1_ras;
    s3_d.ubtb_hit    = s2_q.ubtb_hit;
    s3_d.ubtb_idx    = s2_q.ubtb_idx;
    s3_d.btb_hit     = s2_btb_hit;
    s3_d.btb_set     = s2_set;
    s3_d.btb_way     = s2_way;
    s3_d.btb_written = s2_written;
    s3_d.desc        = s2_desc;
    s3_d.dir_read    = s2_q.dir_read;
    s3_d.tage_dir    = s2_q.dir_read ? dir_rsp.dir & s2_cond : 2'b00;
    s3_d.low_conf    = s2_low_conf;
    s3_d.tage        = s2_q.dir_read ? dir_rsp.meta : '0;
    s3_d.bim_pred    = s2_q.dir_read ? dir_rsp.bim_pred : 2'b00;
    s3_d.bim_hyst    = s2_q.dir_read ? dir_rsp.bim_hyst : 2'b00;
    s3_d.loop_read   = loop_rd_valid_o && loop_useful;
    s3_d.sc_read     = sc_rd_valid_o && !sc_rd_filtered_o;
    s3_d.itt_read    = itt_rd_valid_o && !itt_rd_filtered_o;
    s3_d.replay      = s2_q.replay;
    s3_d.ckpt        = s2_q.ckpt;
  end

  // Compare the next-address candidates with S1's a stage ahead
  // The S3 override then only picks a compare result, because the description is final here.
  logic s3_fall_same_q;
  logic [1:0] s3_target_same_q;
  logic [1:0] s2_target_same;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      s2_target_same[s] = s2_desc.slot[s].target == s2_q.s1.next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last) begin
      s3_q <= s3_d;
      s3_fall_same_q <= sum_equals(s2_q.start, pc_t'(s2_desc.len), s2_q.s1.next);
      s3_target_same_q <= s2_target_same;
    end
  end

  assign valid_o = valid_q;
  assign id_o = s2_q.id;
  assign ras_o = s2_q.s1_ras;
  assign way_hold_o = hold && !flush_valid_i;
  assign s3_valid_o = s3_valid_q;
  assign s3_o = s3_q;
  assign s3_fall_same_o = s3_fall_same_q;
  assign s3_target_same_o = s3_target_same_q;

  // Unused enables
  // The enables of the S1 reads were sampled when the block fired.
  logic unused;
  assign unused = ^{enable_i.ubtb, enable_i.btb, enable_i.tage, enable_i.ras, enable_i.lpbuf,
                    enable_i.waypred};

  // Assertions

`ifndef SYNTHESIS
  // Way miss
  HoldNeedsBlock_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btb_way_hold_i |-> valid_q);

  HoldStopsS1_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btb_way_hold_i |-> !s1_load_i);

  HoldOnce_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_q |-> !btb_way_hold_i);

  HoldAfterRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) btb_way_hold_i |-> s2_q.btb_read);

  SecondCycleKeepsBlock_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_q |-> valid_q);

  // Filtered blocks
  FilteredNoRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && s2_q.filtered |-> !s2_q.btb_read && s2_q.ubtb_hit);

  FilteredNoHold_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && s2_q.filtered |-> !btb_way_hold_i);

  // Replayed blocks
  ReplayNoRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && s2_q.replay |-> !s2_q.btb_read && !s2_q.dir_read && !s2_q.filtered &&
      !s2_q.ubtb_hit && !sc_rd_valid_o && !itt_rd_valid_o && !btb_touch_valid_o);

  // S2 reads belong to a block in its last cycle and follow their enables
  S2ReadsNeedBlock_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_rd_valid_o || sc_rd_valid_o || itt_rd_valid_o |-> last);

  CorrectorAfterTagged_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sc_rd_valid_o |-> dir_claim);

  FilterLoop_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loop_rd_valid_o && enable_i.filter |-> loop_useful);

  // Filtered reads are decided without CTRL.FILTER and leave the metadata empty
  FilteredCorrectorAfterFilteredDirection_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_rd_valid_o && s2_q.dir_filtered |-> sc_rd_filtered_o);

  FilteredDirectionHasNoCondition_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && s2_q.dir_filtered |-> s2_q.filtered && !s2_q.dir_read && s2_cond == 2'b00);

  FilteredCorrectorNotRecorded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last && s3_d.sc_read |-> (s2_cond & s2_low_conf) != 2'b00);

  FilteredIndirectNotRecorded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last && s3_d.itt_read |-> s2_indirect != 2'b00);

  FilteredTouchOnly_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && s2_q.filtered |-> !s2_q.btb_read && btb_touch_valid_o);

  ControlKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        valid_q,
        second_q,
        s3_valid_q,
        btb_touch_valid_o,
        loop_rd_valid_o,
        sc_rd_valid_o,
        itt_rd_valid_o
      }
  ));
`endif

endmodule
