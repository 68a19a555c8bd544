// Prediction stage S4

module ol_pred_s4
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Back-end or decode flush of this cycle
    input logic flush_front_i,

    // S3 result, loaded for every block in S3 and kept valid for a surviving one
    input logic           s3_load_i,
    input logic           s3_valid_i,
    input ftq_id_t        s3_id_i,
    input ol_pred_t       s3_pred_i,
    input blk_len_t       s3_desc_len_i,
    input logic     [1:0] s3_sc_used_i,
    input logic     [1:0] s3_sc_dir_i,
    input sc_thr_t  [1:0] s3_sc_mag_i,
    input logic           s3_itt_hit_i,
    input pc_t            s3_itt_target_i,
    input ol_meta_t       s3_meta_i,
    input ol_ckpt_t       s3_ckpt_i,
    input ras_ptr_t       s3_ras_ptr_i,
    input pc_t            s3_ras_top_i,

    // Corrector threshold at the start of the cycle
    input sc_thr_t sc_thr_i,

    // Stage state for the pipeline
    output logic     valid_o,
    output ftq_id_t  id_o,
    output ol_ckpt_t ckpt_o,

    // Override request and final prediction
    output ol_flush_t ovr_o,
    output logic      final_valid_o,
    output ftq_id_t   final_id_o,
    output ol_pred_t  final_pred_o,
    output ol_meta_t  final_meta_o,
    output ras_ptr_t  final_ras_ptr_o,
    output pc_t       final_ras_top_o
);

  typedef struct packed {
    ftq_id_t       id;
    ol_pred_t      pred;
    blk_len_t      desc_len;
    logic [1:0]    sc_used;
    logic [1:0]    sc_dir;
    sc_thr_t [1:0] sc_mag;
    logic          itt_hit;
    pc_t           itt_target;
    ol_meta_t      meta;
    ol_ckpt_t      ckpt;
    ras_ptr_t      ras_ptr;
    pc_t           ras_top;
  } s4_stage_t;

  // Capture the S3 result
  logic s4_valid_q;
  s4_stage_t s4_q;
  s4_stage_t s4_d;

  always_comb begin
    s4_d.id         = s3_id_i;
    s4_d.pred       = s3_pred_i;
    s4_d.desc_len   = s3_desc_len_i;
    s4_d.sc_used    = s3_sc_used_i;
    s4_d.sc_dir     = s3_sc_dir_i;
    s4_d.sc_mag     = s3_sc_mag_i;
    s4_d.itt_hit    = s3_itt_hit_i;
    s4_d.itt_target = s3_itt_target_i;
    s4_d.meta       = s3_meta_i;
    s4_d.ckpt       = s3_ckpt_i;
    s4_d.ras_ptr    = s3_ras_ptr_i;
    s4_d.ras_top    = s3_ras_top_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_i;
    end
  end

  // Load the stage from every S3 block, so that the flush decision drives only the valid bit
  always_ff @(posedge clk_i) begin
    if (s3_load_i) begin
      s4_q <= s4_d;
    end
  end

  // Compare each slot's corrector magnitude with the threshold
  logic [1:0] may_reverse;
  logic [1:0] over_thr;
  logic [1:0] reversed;
  logic [1:0] s4_dir;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      may_reverse[s] = s4_q.sc_used[s] && s4_q.sc_dir[s] != s4_q.meta.tage_dir[s];
      over_thr[s] = s4_q.sc_mag[s] >= sc_thr_i;
    end
  end

  assign reversed = may_reverse & over_thr;
  assign s4_dir   = s4_q.pred.dir ^ reversed;

  // Predict again for every way the block can end
  // The threshold comes from another unit late in the cycle, so each ending (fall-through, slot 1
  // taken, slot 0 taken) is formed from the stage registers, with the indirect target of a taken
  // indirect slot, and the compare results only pick one at the end.
  localparam logic [1:0] EndDirs[3] = '{2'b00, 2'b10, 2'b01};

  blk_desc_t s4_desc;
  ol_pred_t [2:0] end_pred;
  logic [2:0] end_indirect;
  logic [2:0] end_itt_used;
  pc_t [2:0] end_itt_target;

  always_comb begin
    s4_desc.len  = s4_q.desc_len;
    s4_desc.slot = s4_q.pred.slot;
  end

  always_comb begin
    for (int e = 0; e < 3; e++) begin
      end_pred[e] = predict_block(s4_q.pred.start, s4_desc, EndDirs[e], s4_q.ras_top);
      end_indirect[e] = end_pred[e].taken && is_indirect(end_pred[e].slot[end_pred[e].tslot].kind);
      end_itt_used[e] = end_indirect[e] && s4_q.itt_hit;
      if (end_itt_used[e]) begin
        end_pred[e].next = s4_q.itt_target;
      end
      end_itt_target[e] = end_indirect[e] ? end_pred[e].next : '0;
    end
  end

  // Prepare the result of each pair of compare outcomes
  ol_pred_t [3:0] over_pred;
  logic [3:0] over_itt_used;
  pc_t [3:0] over_itt_target;

  always_comb begin
    logic [1:0] dir;
    logic [1:0] slot_taken;
    logic [1:0] pick;
    for (int o = 0; o < 4; o++) begin
      dir = s4_q.pred.dir ^ (2'(o) & may_reverse);
      for (int s = 0; s < 2; s++) begin
        slot_taken[s] = s4_q.pred.slot[s].valid && (s4_q.pred.slot[s].kind != BR_COND || dir[s]);
      end
      pick = slot_taken[0] ? 2'd2 : slot_taken[1] ? 2'd1 : 2'd0;
      over_pred[o] = end_pred[pick];
      over_pred[o].dir = dir;
      over_itt_used[o] = end_itt_used[pick];
      over_itt_target[o] = end_itt_target[pick];
    end
  end

  // Pick by the compare results
  // The pick is written as a one-hot select, so that the threshold passes only its decode and one
  // and-or level.
  ol_pred_t final_pred;
  logic itt_used;
  pc_t itt_target;

  always_comb begin
    final_pred = '0;
    itt_used   = 1'b0;
    itt_target = '0;
    for (int o = 0; o < 4; o++) begin
      if (over_thr == 2'(o)) begin
        final_pred = final_pred | over_pred[o];
        itt_used   = itt_used | over_itt_used[o];
        itt_target = itt_target | over_itt_target[o];
      end
    end
  end

  // Complete the metadata
  always_comb begin
    final_meta_o             = s4_q.meta;
    final_meta_o.sc.reversed = reversed;
    final_meta_o.itt.used    = itt_used;
    final_meta_o.itt.target  = itt_target;
  end

  // Find the conditional slots that S3's prediction reached
  logic [1:0] reached;
  logic slot0_taken;

  assign slot0_taken = s4_q.pred.slot[0].valid &&
      (s4_q.pred.slot[0].kind != BR_COND || s4_q.pred.dir[0]);
  assign reached[0] = s4_q.pred.slot[0].valid && s4_q.pred.slot[0].kind == BR_COND;
  assign reached[1] = s4_q.pred.slot[1].valid && s4_q.pred.slot[1].kind == BR_COND && !slot0_taken;

  // Request the override when the final prediction leaves S3's path
  // The decision is taken from the registered inputs instead of comparing final_pred with S3,
  // to keep the indirect-target mux and the 38-bit compare off the flush. Reversing a slot that
  // S3 reached flips its history bit, and reversing any other slot changes nothing that is
  // compared. Without such a reversal only the indirect target can move the next address.
  logic s3_indirect_taken;
  logic differs;

  assign s3_indirect_taken = s4_q.pred.taken && is_indirect(s4_q.pred.slot[s4_q.pred.tslot].kind);
  assign differs = (reversed & reached) != 2'b00 ||
      (s3_indirect_taken && s4_q.itt_hit && s4_q.itt_target != s4_q.pred.next);

  always_comb begin
    ovr_o               = '0;
    ovr_o.valid         = s4_valid_q && differs;
    ovr_o.src           = SRC_S4;
    ovr_o.id            = s4_q.id;
    ovr_o.cut           = final_pred.len;
    ovr_o.whole         = 1'b0;
    ovr_o.next          = final_pred.next;
    ovr_o.next_from_ras = 1'b0;
    ovr_o.hist_cnt      = final_pred.hist_cnt;
    ovr_o.hist_bits     = final_pred.hist_bits;
    ovr_o.path_push     = final_pred.path_push;
    ovr_o.path_bits     = final_pred.path_bits;
    ovr_o.ras_op        = final_pred.ras_op;
    ovr_o.ras_push      = final_pred.ras_push;
    ovr_o.fencei        = 1'b0;
  end

  // Write the final prediction unless a back-end or decode flush removes the block
  assign final_valid_o = s4_valid_q && !flush_front_i;
  assign final_id_o = s4_q.id;
  assign final_pred_o = final_pred;
  assign final_ras_ptr_o = s4_q.ras_ptr;
  assign final_ras_top_o = s4_q.ras_top;

  assign valid_o = s4_valid_q;
  assign id_o = s4_q.id;
  assign ckpt_o = s4_q.ckpt;

  // Unused fields
  // S3 leaves the reversal, the indirect use and the indirect target of the metadata to this stage.
  logic unused;
  assign unused = ^{s4_q.meta.sc.reversed, s4_q.meta.itt.used, s4_q.meta.itt.target};

  if (Cfg.block_parcels != BlockParcels) begin : gen_size_check
    $error("ol_pred_s4 needs the package block size");
  end

`ifndef SYNTHESIS
  // Assertions
  SurvivorLoaded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_i |-> s3_load_i);

  OverrideLive_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovr_o.valid |-> s4_valid_q);

  ReverseOnlyUsed_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q |-> (reversed & ~s4_q.sc_used) == 2'b00);

  ReverseOnlyConditional_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && reversed[0] |-> s4_q.pred.slot[0].valid && s4_q.pred.slot[0].kind == BR_COND);

  IndirectOnlyWhenRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s4_valid_q && itt_used |-> s4_q.meta.itt.read);

  // The early override decision equals the compare of the final prediction with S3
  logic full_differs;

  assign full_differs = final_pred.next != s4_q.pred.next ||
      final_pred.hist_cnt != s4_q.pred.hist_cnt || final_pred.hist_bits != s4_q.pred.hist_bits ||
      final_pred.path_push != s4_q.pred.path_push || final_pred.path_bits != s4_q.pred.path_bits;

  // The picked ending equals one prediction with the final directions
  ol_pred_t direct_pred;

  always_comb begin
    direct_pred = predict_block(s4_q.pred.start, s4_desc, s4_dir, s4_q.ras_top);
    if (direct_pred.taken && is_indirect(
            direct_pred.slot[direct_pred.tslot].kind
        ) && s4_q.itt_hit) begin
      direct_pred.next = s4_q.itt_target;
    end
  end

  PickedEndingExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_q |-> final_pred == direct_pred);

  EarlyDiffersExact_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_q |-> differs == full_differs);

  FinalKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s4_valid_q, ovr_o.valid, final_valid_o}
  ));

  FinalPredKnown_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_valid_o |-> !$isunknown(
      final_pred
  ));
`endif

endmodule
