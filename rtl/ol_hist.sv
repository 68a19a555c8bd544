// Global and path history

module ol_hist
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic clear_i,

    // Current state
    output ol_ckpt_t                     cur_o,
    output logic     [GhistUsedBits-1:0] ghist_o,

    // S1 push and checkpoint write
    input logic          push_valid_i,
    // The wrap bit only matters to the FTQ
    /* verilator lint_off UNUSEDSIGNAL */
    input ftq_id_t       push_id_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [1:0] push_cnt_i,
    input logic    [1:0] push_bits_i,
    input logic          path_push_i,
    input logic    [1:0] path_bits_i,

    // Back-end redirect accepted this cycle, broadcast in the next
    input logic    redir_read_valid_i,
    // The wrap bit only matters to the FTQ
    /* verilator lint_off UNUSEDSIGNAL */
    input ftq_id_t redir_read_id_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flush sources, the flush broadcast and the overridden block's checkpoint
    // Only the history fields of a flush are used here. The broadcast and the head of the stage
    // checkpoint are read by the assertions alone, because both wait for the override decisions.
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_flush_t redir_flush_i,
    input ol_flush_t ovr_s4_i,
    input ol_flush_t ovr_s3_i,
    input ol_flush_t flush_i,
    input ol_ckpt_t  stage_ckpt_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RingBits = Cfg.ghist_ring_bits;
  localparam int unsigned CkptEntries = Cfg.ftq_entries;
  localparam int unsigned CkptBits = $bits(ol_ckpt_t);
  localparam int unsigned FoldMax = TageTagMax;
  localparam int unsigned PushMax = 2;
  localparam int unsigned Lengths = 6;
  localparam int unsigned StageLagMax = 7;

  typedef logic [FoldMax-1:0] fold_t;
  typedef logic [$clog2(FoldMax)-1:0] fold_bit_t;
  typedef fold_bit_t fold_pos_t[TageTables];
  typedef fold_bit_t itt_pos_t[IttageTables];

  // Fold bit that takes the leaving history bit, for each table
  function automatic fold_pos_t tage_out_pos(int unsigned delta);
    fold_pos_t pos;
    for (int t = 0; t < TageTables; t++) begin
      pos[t] = fold_bit_t'(TageHistLen[t] % (delta == 0 ? TageIdxBits : TageTagBits[t] + 1 - delta));
    end
    return pos;
  endfunction

  function automatic itt_pos_t itt_out_pos(int unsigned width);
    itt_pos_t pos;
    for (int t = 0; t < IttageTables; t++) begin
      pos[t] = fold_bit_t'(IttageHistLen[t] % width);
    end
    return pos;
  endfunction

  localparam fold_pos_t TageIdxOut = tage_out_pos(0);
  localparam fold_pos_t TageTagAOut = tage_out_pos(1);
  localparam fold_pos_t TageTagBOut = tage_out_pos(2);
  localparam itt_pos_t IttIdxOut = itt_out_pos(IttageIdxBits);
  localparam itt_pos_t IttTagOut = itt_out_pos(IttageTagBits);

  // History lengths of every table, each of them one of the six TAGE lengths
  typedef int unsigned length_pos_t[TageTables];
  typedef int unsigned itt_length_pos_t[IttageTables];

  function automatic length_pos_t tage_length_pos();
    length_pos_t pos;
    for (int t = 0; t < TageTables; t++) begin
      pos[t] = t;
    end
    return pos;
  endfunction

  function automatic itt_length_pos_t itt_length_pos();
    itt_length_pos_t pos;
    for (int t = 0; t < IttageTables; t++) begin
      pos[t] = 0;
      for (int l = 0; l < TageTables; l++) begin
        if (TageHistLen[l] == IttageHistLen[t]) pos[t] = l;
      end
    end
    return pos;
  endfunction

  localparam length_pos_t TageLength = tage_length_pos();
  localparam itt_length_pos_t IttLength = itt_length_pos();

  // Bits pushed in one cycle
  typedef struct packed {
    logic [1:0] cnt;
    logic [1:0] bits;
    logic       path_push;
    logic [1:0] path_bits;
  } push_t;

  // Shift one bit into a fold of the given width, and take out the bit that leaves the window
  function automatic fold_t fold_push(fold_t fold, int unsigned width, fold_bit_t out_pos,
                                      logic in_bit, logic out_bit);
    fold_t shifted;
    shifted = '0;
    for (int unsigned j = 0; j < FoldMax; j++) begin
      if (j < width) begin
        shifted[j] = (j == 0) ? fold[width-1] : fold[j-1];
      end
    end
    shifted[0] = shifted[0] ^ in_bit;
    shifted[out_pos] = shifted[out_pos] ^ out_bit;
    return shifted;
  endfunction

  // State
  logic [RingBits-1:0] ring_q;
  ol_ckpt_t cur_q;
  logic restore_q;
  push_t restore_push_q;
  ol_ckpt_t ckpt_rdata;

  // Push of a flush, nothing for a block removed whole
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic push_t flush_push(ol_flush_t flush);
    push_t result;
    result.cnt = flush.whole ? 2'd0 : flush.hist_cnt;
    result.bits = flush.hist_bits;
    result.path_push = flush.path_push && !flush.whole;
    result.path_bits = flush.path_bits;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the flush sources
  // The redirect flush and the checkpoint read are early, so the state, push, leaving bits and
  // ring writes of every other case are prepared first, and the late override valids only pick
  // the stage case at the end.
  logic flush_valid;
  logic flush_stage;
  logic flush_backend;
  logic flush_decode;
  logic from_ckpt;
  logic push_fire;
  logic push_early;
  ol_flush_t stage_flush;

  assign flush_valid = redir_flush_i.valid || ovr_s4_i.valid || ovr_s3_i.valid;
  assign flush_backend = redir_flush_i.valid && redir_flush_i.src == SRC_BACKEND;
  assign flush_decode = redir_flush_i.valid && redir_flush_i.src == SRC_DECODE;
  assign flush_stage = !redir_flush_i.valid && (ovr_s4_i.valid || ovr_s3_i.valid);
  assign stage_flush = ovr_s4_i.valid ? ovr_s4_i : ovr_s3_i;
  assign from_ckpt = flush_backend || restore_q;
  assign push_fire = push_valid_i && !flush_valid && !restore_q && !clear_i;
  assign push_early = push_valid_i && !redir_flush_i.valid && !restore_q && !clear_i;

  // Keep the head of every block's checkpoint
  // The heads of the blocks in S3 and S4 are read by their IDs, which are early, whereas the
  // stage checkpoint waits for the override select. The write leaves out the override valids,
  // because S1 never fires in a flush cycle.
  ghist_ptr_t head_q[CkptEntries];

  always_ff @(posedge clk_i) begin
    if (push_early) begin
      head_q[push_id_i[FtqIdxBits-1:0]] <= cur_q.head;
    end
  end

  // Rotate the ring so that its top bit is the newest one before the push
  // One log shifter serves the current windows and the trace output, and a second one the
  // checkpoint read, of which only the leaving bits are kept.
  function automatic logic [RingBits-1:0] rotate(logic [RingBits-1:0] ring, ghist_ptr_t head);
    logic [RingBits-1:0] rotated;
    rotated = ring;
    for (int b = 0; b < GhistPtrBits; b++) begin
      if (head[b]) begin
        rotated = (rotated >> (1 << b)) | (rotated << (RingBits - (1 << b)));
      end
    end
    return rotated;
  endfunction

  logic [RingBits-1:0] window;
  logic [RingBits-1:0] ckpt_window;

  assign window = rotate(ring_q, cur_q.head);
  assign ckpt_window = rotate(ring_q, ckpt_rdata.head);

  // Read the bits that leave each window, by history length
  // An overridden block's checkpoint lies at most three blocks of two bits behind the current
  // head, so its leaving bits are read from the current window at that lag.
  ghist_ptr_t [1:0] stage_head;
  ghist_ptr_t [1:0] stage_lag;
  logic [PushMax-1:0][Lengths-1:0] cur_out;
  logic [PushMax-1:0][Lengths-1:0] ckpt_out;
  logic [1:0][PushMax-1:0][Lengths-1:0] stage_out;

  assign stage_head[0] = head_q[ovr_s4_i.id[FtqIdxBits-1:0]];
  assign stage_head[1] = head_q[ovr_s3_i.id[FtqIdxBits-1:0]];

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      stage_lag[g] = cur_q.head - stage_head[g];
    end
    for (int p = 0; p < PushMax; p++) begin
      for (int l = 0; l < Lengths; l++) begin
        cur_out[p][l]  = window[RingBits-TageHistLen[l]+p];
        ckpt_out[p][l] = ckpt_window[RingBits-TageHistLen[l]+p];
        for (int g = 0; g < 2; g++) begin
          stage_out[g][p][l] = 1'b0;
          for (int d = 0; d < StageLagMax; d++) begin
            if (stage_lag[g] == ghist_ptr_t'(d)) begin
              stage_out[g][p][l] = window[RingBits-TageHistLen[l]+p-d];
            end
          end
        end
      end
    end
  end

  // Prepare every case but the stage flush
  ol_ckpt_t early_base;
  push_t early_push;
  logic [PushMax-1:0][Lengths-1:0] early_out;

  always_comb begin
    early_base = from_ckpt ? ckpt_rdata : cur_q;
    early_out  = from_ckpt ? ckpt_out : cur_out;
    early_push = '0;
    if (flush_backend) begin
      early_push = flush_push(redir_flush_i);
    end else if (restore_q) begin
      early_push = restore_push_q;
    end else if (push_early) begin
      early_push = '{
          cnt: push_cnt_i,
          bits: push_bits_i,
          path_push: path_push_i,
          path_bits: path_bits_i
      };
    end
  end

  // Decode the write position and the head after each push count, for each case
  function automatic logic [RingBits-1:0] position(ghist_ptr_t head);
    logic [RingBits-1:0] hot;
    hot = '0;
    hot[head] = 1'b1;
    return hot;
  endfunction

  typedef ghist_ptr_t [PushMax:0] heads_t;

  function automatic heads_t advance(ghist_ptr_t head);
    heads_t heads;
    for (int k = 0; k <= PushMax; k++) begin
      heads[k] = head + ghist_ptr_t'(k);
    end
    return heads;
  endfunction

  logic [RingBits-1:0] early_at;
  logic [1:0][RingBits-1:0] stage_at;
  heads_t early_heads;
  heads_t [1:0] stage_heads;

  assign early_at = position(early_base.head);
  assign early_heads = advance(early_base.head);

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      stage_at[g] = position(stage_head[g]);
      stage_heads[g] = advance(stage_head[g]);
    end
  end

  // Push up to two bits onto a state, oldest first
  typedef struct packed {
    logic [RingBits-1:0] ring;
    ol_ckpt_t            ckpt;
  } state_t;

  function automatic state_t apply(logic [RingBits-1:0] ring, ol_ckpt_t base,
                                   logic [RingBits-1:0] at, heads_t heads, push_t push,
                                   logic [PushMax-1:0][Lengths-1:0] leave);
    state_t result;
    logic [PushMax-1:0][TageTables-1:0] tage_out;
    logic [PushMax-1:0][IttageTables-1:0] itt_out;
    for (int p = 0; p < PushMax; p++) begin
      for (int t = 0; t < TageTables; t++) begin
        tage_out[p][t] = leave[p][TageLength[t]];
      end
      for (int t = 0; t < IttageTables; t++) begin
        itt_out[p][t] = leave[p][IttLength[t]];
      end
    end
    result.ckpt = base;
    result.ckpt.head = heads[push.cnt>2'(PushMax)?PushMax : int'(push.cnt)];
    for (int i = 0; i < RingBits; i++) begin
      result.ring[i] = ring[i];
      for (int p = 0; p < PushMax; p++) begin
        if (push.cnt > 2'(p) && at[(i+RingBits-p)%RingBits]) begin
          result.ring[i] = push.bits[p];
        end
      end
    end
    for (int p = 0; p < PushMax; p++) begin
      if (push.cnt > 2'(p)) begin
        for (int t = 0; t < TageTables; t++) begin
          result.ckpt.tage_idx[t] = TageIdxBits'(fold_push(
              fold_t'(result.ckpt.tage_idx[t]),
              TageIdxBits,
              TageIdxOut[t],
              push.bits[p],
              tage_out[p][t]
          ));
          result.ckpt.tage_tag_a[t] = fold_push(
              result.ckpt.tage_tag_a[t],
              TageTagBits[t],
              TageTagAOut[t],
              push.bits[p],
              tage_out[p][t]
          );
          result.ckpt.tage_tag_b[t] = (TageTagMax - 1)'(fold_push(
              fold_t'(result.ckpt.tage_tag_b[t]),
              TageTagBits[t] - 1,
              TageTagBOut[t],
              push.bits[p],
              tage_out[p][t]
          ));
        end
        for (int t = 0; t < IttageTables; t++) begin
          result.ckpt.itt_idx[t] = IttageIdxBits'(fold_push(
              fold_t'(result.ckpt.itt_idx[t]),
              IttageIdxBits,
              IttIdxOut[t],
              push.bits[p],
              itt_out[p][t]
          ));
          result.ckpt.itt_tag[t] = IttageTagBits'(fold_push(
              fold_t'(result.ckpt.itt_tag[t]),
              IttageTagBits,
              IttTagOut[t],
              push.bits[p],
              itt_out[p][t]
          ));
        end
      end
    end
    if (push.path_push) begin
      result.ckpt.path = {base.path[PathBits-3:0], push.path_bits};
    end
    return result;
  endfunction

  // Form the next state of every case, then pick the stage override last
  state_t early_next;
  state_t [1:0] stage_next;
  ghist_ptr_t base_head;
  ol_ckpt_t next;
  logic [RingBits-1:0] ring_next;

  assign early_next = apply(ring_q, early_base, early_at, early_heads, early_push, early_out);
  assign stage_next[0] = apply(
      ring_q, stage_ckpt_i, stage_at[0], stage_heads[0], flush_push(ovr_s4_i), stage_out[0]
  );
  assign stage_next[1] = apply(
      ring_q, stage_ckpt_i, stage_at[1], stage_heads[1], flush_push(ovr_s3_i), stage_out[1]
  );

  always_comb begin
    {ring_next, next} = early_next;
    base_head = early_base.head;
    if (flush_stage && ovr_s4_i.valid) begin
      {ring_next, next} = stage_next[0];
      base_head = stage_head[0];
    end else if (flush_stage) begin
      {ring_next, next} = stage_next[1];
      base_head = stage_head[1];
    end
  end

  // Update ring, head, path and folds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
      cur_q  <= '0;
    end else if (clear_i) begin
      ring_q <= '0;
      cur_q  <= '0;
    end else begin
      ring_q <= ring_next;
      cur_q  <= next;
    end
  end

  // Load a decode redirect checkpoint one cycle after its read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q      <= 1'b0;
      restore_push_q <= '0;
    end else begin
      restore_q <= flush_decode && !clear_i;
      if (flush_decode) begin
        restore_push_q <= flush_push(redir_flush_i);
      end
    end
  end

  // Checkpoint array
  // A back-end redirect reads at its acceptance and takes the port from a decode redirect of that
  // cycle, whose restore its own flush replaces in the next cycle.
  logic [CkptBits-1:0] ckpt_rdata_raw;
  logic ckpt_re;
  ftq_idx_t ckpt_raddr;

  assign ckpt_re = redir_read_valid_i || flush_decode;
  assign ckpt_raddr = redir_read_valid_i ? redir_read_id_i[FtqIdxBits-1:0] :
      redir_flush_i.id[FtqIdxBits-1:0];

  ol_regfile #(
      .Depth(CkptEntries),
      .Width(CkptBits)
  ) u_ckpt (
      .clk_i  (clk_i),
      .we_i   (push_fire),
      .waddr_i(push_id_i[FtqIdxBits-1:0]),
      .wdata_i(cur_q),
      .re_i   (ckpt_re),
      .raddr_i(ckpt_raddr),
      .rdata_o(ckpt_rdata_raw)
  );

  assign ckpt_rdata = ol_ckpt_t'(ckpt_rdata_raw);

  // Check parameters
  if (RingBits != GhistRingBits || CkptEntries != FtqEntries) begin : gen_size_check
    $error("ol_hist needs the package ring and FTQ sizes");
  end
  for (genvar t = 0; t < IttageTables; t++) begin : gen_length_check
    if (TageHistLen[IttLength[t]] != IttageHistLen[t]) begin : gen_missing
      $error("ol_hist needs every ITTAGE history length among the TAGE ones");
    end
  end

  // Outputs
  assign cur_o = cur_q;

  // The newest bits, valid whenever S1 can fire (no flush or restore in the cycle)
  always_comb begin
    for (int k = 0; k < GhistUsedBits; k++) begin
      ghist_o[k] = window[RingBits-1-k];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  FlushSourcesAgree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_i.valid == flush_valid &&
      (flush_backend || flush_decode ? flush_i == redir_flush_i : 1'b1) &&
      (flush_stage ? flush_i == stage_flush : 1'b1));
  StageHeadAgrees_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_stage |-> base_head == stage_ckpt_i.head);
  StageLagBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_stage |-> stage_lag[ovr_s4_i.valid ? 0 : 1] < ghist_ptr_t'(StageLagMax));
  NoPushInFlush_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> !flush_i.valid);
  NoPushInRestore_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> !restore_q);
  PushCount_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> push_cnt_i <= 2'd2);
  FlushCount_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush_i.valid |-> flush_i.hist_cnt <= 2'd2);
  NoStageFlushInRestore_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_stage |-> !restore_q);
  BackendFlushRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_backend |-> $past(
      redir_read_valid_i
  ));
  BackendFlushReadRow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_backend |-> $past(
      ckpt_raddr
  ) == flush_i.id[FtqIdxBits-1:0]);
  ReadBroadcast_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redir_read_valid_i && !clear_i |=> flush_backend);
`endif

endmodule
