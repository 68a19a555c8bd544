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

    // Restore from a stage copy or from the checkpoint array
    // Only the history fields of a flush are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_flush_t flush_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ol_ckpt_t  stage_ckpt_i
);

  localparam int unsigned RingBits = Cfg.ghist_ring_bits;
  localparam int unsigned CkptEntries = Cfg.ftq_entries;
  localparam int unsigned CkptBits = $bits(ol_ckpt_t);
  localparam int unsigned FoldMax = TageTagMax;
  localparam int unsigned PushMax = 2;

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

  // Flush decode
  logic flush_stage;
  logic flush_backend;
  logic flush_decode;
  logic push_fire;
  push_t flush_push;

  assign flush_stage = flush_i.valid && (flush_i.src == SRC_S3 || flush_i.src == SRC_S4);
  assign flush_backend = flush_i.valid && flush_i.src == SRC_BACKEND;
  assign flush_decode = flush_i.valid && flush_i.src == SRC_DECODE;
  assign push_fire = push_valid_i && !flush_i.valid && !restore_q && !clear_i;
  // Push nothing for a block removed whole
  assign flush_push = '{
          cnt: flush_i.whole ? 2'd0 : flush_i.hist_cnt,
          bits: flush_i.hist_bits,
          path_push: flush_i.path_push && !flush_i.whole,
          path_bits: flush_i.path_bits
      };

  // Select the state to push onto
  ol_ckpt_t base;
  push_t push;

  always_comb begin
    base = cur_q;
    push = '{cnt: push_cnt_i, bits: push_bits_i, path_push: path_push_i, path_bits: path_bits_i};
    if (flush_stage) begin
      base = stage_ckpt_i;
      push = flush_push;
    end else if (flush_backend) begin
      base = ckpt_rdata;
      push = flush_push;
    end else if (restore_q) begin
      base = ckpt_rdata;
      push = restore_push_q;
    end else if (!push_fire) begin
      push = '0;
    end
  end

  // Rotate the ring so that its top bit is the newest one before the push
  // One log shifter serves every window and the trace output, instead of a wide mux per bit.
  logic [RingBits-1:0] window;

  always_comb begin
    window = ring_q;
    for (int b = 0; b < GhistPtrBits; b++) begin
      if (base.head[b]) begin
        window = (window >> (1 << b)) | (window << (RingBits - (1 << b)));
      end
    end
  end

  // Read the bits that leave each window
  logic [PushMax-1:0][  TageTables-1:0] tage_out;
  logic [PushMax-1:0][IttageTables-1:0] itt_out;

  always_comb begin
    for (int p = 0; p < PushMax; p++) begin
      for (int t = 0; t < TageTables; t++) begin
        tage_out[p][t] = window[RingBits-TageHistLen[t]+p];
      end
      for (int t = 0; t < IttageTables; t++) begin
        itt_out[p][t] = window[RingBits-IttageHistLen[t]+p];
      end
    end
  end

  // Push up to two bits, oldest first
  ol_ckpt_t next;
  logic [RingBits-1:0] ring_next;

  always_comb begin
    next = base;
    ring_next = ring_q;
    for (int p = 0; p < PushMax; p++) begin
      if (push.cnt > 2'(p)) begin
        ring_next[next.head] = push.bits[p];
        for (int t = 0; t < TageTables; t++) begin
          next.tage_idx[t] = TageIdxBits'(fold_push(fold_t'(next.tage_idx[t]), TageIdxBits,
                                                    TageIdxOut[t], push.bits[p], tage_out[p][t]));
          next.tage_tag_a[t] = fold_push(next.tage_tag_a[t], TageTagBits[t], TageTagAOut[t],
                                         push.bits[p], tage_out[p][t]);
          next.tage_tag_b[t] = (TageTagMax - 1)'(fold_push(
            fold_t'(next.tage_tag_b[t]),
            TageTagBits[t] - 1,
            TageTagBOut[t],
            push.bits[p],
            tage_out[p][t]
          ));
        end
        for (int t = 0; t < IttageTables; t++) begin
          next.itt_idx[t] = IttageIdxBits'(fold_push(fold_t'(next.itt_idx[t]), IttageIdxBits,
                                                     IttIdxOut[t], push.bits[p], itt_out[p][t]));
          next.itt_tag[t] = IttageTagBits'(fold_push(fold_t'(next.itt_tag[t]), IttageTagBits,
                                                     IttTagOut[t], push.bits[p], itt_out[p][t]));
        end
        next.head = next.head + ghist_ptr_t'(1);
      end
    end
    if (push.path_push) begin
      next.path = {base.path[PathBits-3:0], push.path_bits};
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
        restore_push_q <= flush_push;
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
      flush_i.id[FtqIdxBits-1:0];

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
