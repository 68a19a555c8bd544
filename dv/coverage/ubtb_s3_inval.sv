// Micro-BTB S3 invalidation under the inclusion rules

// The environment follows one key (start, context ID) and its BTB set. It knows whether a BTB read
// of the key would find it, and lets that change only in a cycle with a BTB write to the key's set,
// a clear, a reclaim of the key's context ID or a reset. A flush or reclaim sweep holds prediction
// from the cycle of its micro-BTB clear to its end, so it is taken to change the BTB in that cycle.
// A block with the key reads the BTB at S1, reaches S3 two cycles later (three after a way miss),
// and is presented at S3 only when the BTB did not change for its key from its S1 cycle to the
// cycle before its S3, with the BTB hit that its read gives. Blocks of other keys are left free.
// CTRL changes at most once in two cycles, because the CSR port takes one access at a time and
// answers in the next cycle. A reclaim holds S1 until S2 to S4 are empty, so it meets no block.
// The proof leaves the pseudo-LRU state free, so the S1 lookup, which only touches that state, is
// tied off.
module ubtb_s3_inval
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracked key, taken in the first cycle
    input pc_t      key_pc_i,
    input ctx_id_t  key_ctx_i,
    input btb_set_t key_set_i,

    // BTB holds the key, CTRL.UBTB and CTRL.BTB
    input logic has_i,
    input logic ubtb_bit_i,
    input logic btb_bit_i,

    // S1 read of a block with the key, and its way miss
    input logic key_s1_i,
    input logic key_way_miss_i,

    // Entry that the proof follows, taken in the first cycle
    input ubtb_idx_t entry_i,

    // Other inputs of ol_ubtb
    input logic            clear_i,
    input ctx_id_t         ctx_i,
    input logic            pending_valid_i,
    input btb_set_t        pending_set_i,
    input logic            pending_region_i,
    input logic            s3_valid_i,
    input pc_t             s3_pc_i,
    input ctx_id_t         s3_ctx_i,
    input logic            s3_btb_hit_i,
    input btb_set_t        s3_set_i,
    input btb_way_t        s3_way_i,
    input blk_desc_t       s3_desc_i,
    input logic      [1:0] s3_dir_i,
    input logic            inval_valid_i,
    input btb_set_t        inval_set_i,
    input logic            region_write_i,
    input logic            reclaim_i,
    input ctx_id_t         reclaim_ctx_i
);

  logic first = 1'b1;

  always_ff @(posedge clk_i) first <= 1'b0;

  // Reset in the first cycle
  always_comb if (first) assume (!rst_ni);

  // Hold the key
  pc_t key_pc;
  ctx_id_t key_ctx;
  btb_set_t key_set;
  pc_t key_pc_q;
  ctx_id_t key_ctx_q;
  btb_set_t key_set_q;

  assign key_pc  = first ? key_pc_i : key_pc_q;
  assign key_ctx = first ? key_ctx_i : key_ctx_q;
  assign key_set = first ? key_set_i : key_set_q;

  always_ff @(posedge clk_i) begin
    key_pc_q  <= key_pc;
    key_ctx_q <= key_ctx;
    key_set_q <= key_set;
  end

  // Space CTRL changes two cycles apart, with the reset value in reset
  // ctrl_q1 to ctrl_q3 hold CTRL of the last three cycles.
  logic [1:0] ctrl;
  logic [1:0] ctrl_q1;
  logic [1:0] ctrl_q2;
  logic [1:0] ctrl_q3;

  assign ctrl = {ubtb_bit_i, btb_bit_i};

  always_ff @(posedge clk_i) begin
    ctrl_q1 <= ctrl;
    ctrl_q2 <= ctrl_q1;
    ctrl_q3 <= ctrl_q2;
  end

  always_comb if (!rst_ni) assume (ctrl == 2'b11);
  always_comb assume (!(ctrl != ctrl_q1 && ctrl_q1 != ctrl_q2));

  // Change the BTB contents of the key only after a write to its set, a clear, a reclaim or reset
  logic key_event;
  logic key_event_q;
  logic has_q;

  assign key_event = (inval_valid_i && inval_set_i == key_set) || clear_i ||
      (reclaim_i && reclaim_ctx_i == key_ctx) || !rst_ni;

  always_ff @(posedge clk_i) begin
    has_q <= has_i;
    key_event_q <= key_event;
  end

  always_comb if (!first && !key_event_q) assume (has_i == has_q);

  // Follow blocks with the key from S1 to S3
  // may_hit is the BTB hit of the S1 read, must_hit also needs CTRL.BTB in every later S2 cycle.
  // A read that the key's content allows can miss only when CTRL.BTB was clear, so a hit needs
  // may_hit and a miss needs must_hit clear.
  logic s2_valid_q;
  logic s2_way_miss_q;
  logic s2_has_q;
  logic s2_may_q;
  logic s2_ok;
  logic s2b_valid_q;
  logic s2b_has_q;
  logic s2b_may_q;
  logic s2b_ok_q;
  logic s2b_ok;
  logic s3_key_valid_q;
  logic s3_key_way_miss_q;
  logic s3_key_has_q;
  logic s3_key_may_q;
  logic s3_key_must_q;
  logic s3_key_ok_q;
  logic s3_key_ok;

  assign s2_ok = has_i == s2_has_q;
  assign s2b_ok = s2b_ok_q && has_i == s2b_has_q;
  assign s3_key_ok = s3_key_ok_q && has_i == s3_key_has_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2b_valid_q <= 1'b0;
      s3_key_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= key_s1_i;
      s2b_valid_q <= s2_valid_q && s2_way_miss_q;
      s3_key_valid_q <= (s2_valid_q && !s2_way_miss_q) || s2b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_way_miss_q <= key_way_miss_i;
    s2_has_q <= has_i;
    s2_may_q <= has_i && btb_bit_i;
    s2b_has_q <= s2_has_q;
    s2b_may_q <= s2_may_q && btb_bit_i;
    s2b_ok_q <= s2_ok;
    s3_key_way_miss_q <= s2b_valid_q;
    if (s2b_valid_q) begin
      s3_key_has_q  <= s2b_has_q;
      s3_key_may_q  <= s2b_may_q;
      s3_key_must_q <= s2b_may_q && btb_bit_i;
      s3_key_ok_q   <= s2b_ok;
    end else begin
      s3_key_has_q  <= s2_has_q;
      s3_key_may_q  <= s2_may_q;
      s3_key_must_q <= s2_may_q && btb_bit_i;
      s3_key_ok_q   <= s2_ok;
    end
  end

  // Fire no S1 in the first S2 cycle of a way miss
  always_comb if (s2_valid_q && s2_way_miss_q) assume (!key_s1_i);

  // Reclaim only with no block in flight
  always_comb
    if (reclaim_i) begin
      assume (!s3_valid_i && !key_s1_i && !s2_valid_q && !s2b_valid_q && !s3_key_valid_q);
    end

  // Present a block with the key only as its S1 read and the BTB allow
  logic s3_key;

  assign s3_key = s3_valid_i && s3_pc_i == key_pc && s3_ctx_i == key_ctx;

  always_comb
    if (s3_key) begin
      assume (s3_key_valid_q && s3_key_ok && s3_set_i == key_set);
      assume (s3_btb_hit_i ? s3_key_may_q : !s3_key_must_q);
    end

  ol_ubtb dut (
      .clk_i           (clk_i),
      .clk_en_i        (1'b1),
      .rst_ni          (rst_ni),
      .enable_i        (ubtb_bit_i && btb_bit_i),
      .clear_i         (clear_i),
      .ctx_i           (ctx_i),
      .lookup_valid_i  (1'b0),
      .lookup_pc_i     ('0),
      .lookup_hit_o    (),
      .lookup_idx_o    (),
      .lookup_entry_o  (),
      .lookup_stale_o  (),
      .pending_valid_i (pending_valid_i),
      .pending_set_i   (pending_set_i),
      .pending_region_i(pending_region_i),
      .s3_valid_i      (s3_valid_i),
      .s3_pc_i         (s3_pc_i),
      .s3_ctx_i        (s3_ctx_i),
      .s3_btb_hit_i    (s3_btb_hit_i),
      .s3_set_i        (s3_set_i),
      .s3_way_i        (s3_way_i),
      .s3_desc_i       (s3_desc_i),
      .s3_dir_i        (s3_dir_i),
      .inval_valid_i   (inval_valid_i),
      .inval_set_i     (inval_set_i),
      .region_write_i  (region_write_i),
      .reclaim_i       (reclaim_i),
      .reclaim_ctx_i   (reclaim_ctx_i),
      .read_o          (),
      .write_o         ()
  );

  // Name the S3 invalidation of the key, and cover the writes that show the environment is not empty
  logic key_fill;
  logic key_rewrite;
  logic key_miss;
  logic key_inval;
  logic key_held_ctrl;

  assign key_fill = s3_key && dut.s3_write && !dut.s3_present;
  assign key_rewrite = s3_key && dut.s3_write && dut.s3_present;
  assign key_miss = s3_key && !s3_btb_hit_i;
  assign key_inval = s3_key && dut.s3_drop;
  assign key_held_ctrl = dut.s3_present && s3_key && ctrl_q1 != ctrl_q2;

`ifdef UBTB_PROVE
  // Prove by induction that no entry holds the key when a block with the key that missed the BTB
  // is at S3, which is every S3 invalidation of the key. The entry is any one, taken in the first
  // cycle. The lemmas are the inclusion rule for that entry (an entry with the key was copied from
  // the key's set, the BTB still holds the key, and CTRL.BTB was set in the last three cycles), the
  // spacing of CTRL changes, and what the tracked S1 reads recorded.
  ubtb_idx_t entry;
  ubtb_idx_t entry_q;
  logic key_entry;

  assign entry = first ? entry_i : entry_q;

  always_ff @(posedge clk_i) entry_q <= entry;

  assign key_entry = dut.valid_q[entry] && dut.entry_q[entry].start == key_pc &&
      dut.entry_q[entry].ctx == key_ctx;

  // Hold the history lemmas from the start, as the bookkeeping registers start from any value
  logic [3:0] history_ok;

  assign history_ok[0] = !(ctrl_q1 != ctrl_q2 && ctrl_q2 != ctrl_q3);
  assign history_ok[1] = s2_may_q == (s2_has_q && ctrl_q1[0]);
  assign history_ok[2] = s2b_may_q == (s2b_has_q && ctrl_q2[0] && ctrl_q1[0]);
  assign history_ok[3] = s3_key_may_q == (s3_key_has_q && ctrl_q2[0] &&
      (!s3_key_way_miss_q || ctrl_q3[0])) && s3_key_must_q == (s3_key_may_q && ctrl_q1[0]);

  always_comb if (first) assume (history_ok == '1);

  always_comb
    if (!first) begin
      assert (history_ok == '1);
      assert (!key_entry || (has_i && ctrl_q1 == 2'b11 && ctrl_q2[0] && ctrl_q3[0] &&
          dut.entry_q[entry].set == key_set));
      assert (!(s3_key && !s3_btb_hit_i && key_entry));
    end
`endif

`ifndef UBTB_PROVE
  always_comb if (rst_ni) cover (key_fill);
  always_comb if (rst_ni) cover (key_rewrite);
  always_comb if (rst_ni) cover (key_miss);
  always_comb if (rst_ni) cover (key_held_ctrl);
`endif

endmodule
