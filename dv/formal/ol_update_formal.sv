// Update queue proof harness

module ol_update_formal
  import ol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,
    input ol_sweep_t       sweep_i,

    input logic       commit_valid_i,
    input ol_update_t commit_i,
    input logic       decode_valid_i,
    input ol_update_t decode_i,

    input ol_btb_upd_rsp_t                     btb_rsp_i,
    input logic                                region_hit_i,
    input region_idx_t                         region_idx_i,
    input ol_bim_upd_rsp_t                     bim_rsp_i,
    input ol_tage_upd_rsp_t [  TageTables-1:0] tage_rsp_i,
    input ol_sc_upd_rsp_t                      sc_rsp_i,
    input ol_itt_upd_rsp_t  [IttageTables-1:0] itt_rsp_i
);

  localparam int unsigned Depth = 4;

  // Shrink the queue, the one size of the configuration that this unit reads
  function automatic ol_cfg_t formal_cfg();
    ol_cfg_t cfg;
    cfg = OL_CFG;
    cfg.update_queue = Depth;
    return cfg;
  endfunction

  localparam ol_cfg_t Cfg = formal_cfg();

  logic commit_drop;
  logic decode_drop;
  ol_btb_upd_req_t btb_req;
  upper_t region_upper;
  ctx_id_t region_ctx;
  ol_bim_upd_req_t bim_req;
  ol_tage_upd_req_t [TageTables-1:0] tage_req;
  ol_sc_upd_req_t sc_req;
  ol_itt_upd_req_t [IttageTables-1:0] itt_req;
  logic hold;
  logic bim_silent;
  logic [TageTables-1:0] tage_silent;
  logic sc_silent;
  logic [IttageTables-1:0] itt_silent;
  logic empty;
  logic [CtxIds-1:0] ctx_in_use;

  ol_update #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .discard_i     (discard_i),
      .sweep_i       (sweep_i),
      .commit_valid_i(commit_valid_i),
      .commit_i      (commit_i),
      .decode_valid_i(decode_valid_i),
      .decode_i      (decode_i),
      .commit_drop_o (commit_drop),
      .decode_drop_o (decode_drop),
      .btb_req_o     (btb_req),
      .btb_rsp_i     (btb_rsp_i),
      .region_upper_o(region_upper),
      .region_ctx_o  (region_ctx),
      .region_hit_i  (region_hit_i),
      .region_idx_i  (region_idx_i),
      .bim_req_o     (bim_req),
      .bim_rsp_i     (bim_rsp_i),
      .tage_req_o    (tage_req),
      .tage_rsp_i    (tage_rsp_i),
      .sc_req_o      (sc_req),
      .sc_rsp_i      (sc_rsp_i),
      .itt_req_o     (itt_req),
      .itt_rsp_i     (itt_rsp_i),
      .hold_o        (hold),
      .bim_silent_o  (bim_silent),
      .tage_silent_o (tage_silent),
      .sc_silent_o   (sc_silent),
      .itt_silent_o  (itt_silent),
      .empty_o       (empty),
      .ctx_in_use_o  (ctx_in_use)
  );

`ifdef OL_FORMAL_LEMMAS
  // Tie each checked port engine to the checker's view of its array
  localparam logic [11:0] LinkArrays = `OL_FORMAL_ARRAYS;
  localparam int unsigned IdxBits = $clog2(Depth);

  QueueInRange_A :
  assert property (@(posedge clk_i) !rst_ni || dut.count_q <= (IdxBits + 1)'(Depth));

  PendingOnlyLive_A :
  assert property (@(posedge clk_i) !rst_ni || (dut.busy & ~dut.live) == '0);

  if (LinkArrays[0]) begin : g_link_btb
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_btb (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_btb.u_port.count_q),
        .port_head (dut.u_btb.u_port.head_q),
        .port_rows (dut.u_btb.u_port.row_view),
        .port_wait (dut.u_btb.u_port.wait_q),
        .port_hold (dut.u_btb.u_port.hold_q),
        .port_idx  (dut.u_btb.u_port.idx_view),
        .pending   (dut.pend_q[0]),
        .queue_head(dut.head_q),
        .done      (dut.done[0]),
        .done_idx  (dut.done_idx[0]),
        .complete  (dut.u_checker.complete[0]),
        .fifo_count(dut.u_checker.fifo_count_q[0]),
        .fifo_head (dut.u_checker.fifo_head_q[0]),
        .fifo_rows (dut.u_checker.fifo_row_q[0]),
        .starve    (dut.u_checker.starve_q[0]),
        .hold_due  (dut.u_checker.hold_due_q[0])
    );
  end

  if (LinkArrays[1]) begin : g_link_bim
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(8)
    ) u_link_bim (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_bim.u_port.count_q),
        .port_head (dut.u_bim.u_port.head_q),
        .port_rows (dut.u_bim.u_port.row_view),
        .port_wait (dut.u_bim.u_port.wait_q),
        .port_hold (dut.u_bim.u_port.hold_q),
        .port_idx  (dut.u_bim.u_port.idx_view),
        .pending   (dut.pend_q[1]),
        .queue_head(dut.head_q),
        .done      (dut.done[1]),
        .done_idx  (dut.done_idx[1]),
        .complete  (dut.u_checker.complete[1]),
        .fifo_count(dut.u_checker.fifo_count_q[1]),
        .fifo_head (dut.u_checker.fifo_head_q[1]),
        .fifo_rows (dut.u_checker.fifo_row_q[1]),
        .starve    (dut.u_checker.starve_q[1]),
        .hold_due  (dut.u_checker.hold_due_q[1])
    );
  end

  if (LinkArrays[2]) begin : g_link_sc
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(8)
    ) u_link_sc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_sc.u_port.count_q),
        .port_head (dut.u_sc.u_port.head_q),
        .port_rows (dut.u_sc.u_port.row_view),
        .port_wait (dut.u_sc.u_port.wait_q),
        .port_hold (dut.u_sc.u_port.hold_q),
        .port_idx  (dut.u_sc.u_port.idx_view),
        .pending   (dut.pend_q[2]),
        .queue_head(dut.head_q),
        .done      (dut.done[2]),
        .done_idx  (dut.done_idx[2]),
        .complete  (dut.u_checker.complete[2]),
        .fifo_count(dut.u_checker.fifo_count_q[2]),
        .fifo_head (dut.u_checker.fifo_head_q[2]),
        .fifo_rows (dut.u_checker.fifo_row_q[2]),
        .starve    (dut.u_checker.starve_q[2]),
        .hold_due  (dut.u_checker.hold_due_q[2])
    );
  end

  if (LinkArrays[3]) begin : g_link_tage0
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_tage0 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_tage.g_table[0].u_port.count_q),
        .port_head (dut.u_tage.g_table[0].u_port.head_q),
        .port_rows (dut.u_tage.g_table[0].u_port.row_view),
        .port_wait (dut.u_tage.g_table[0].u_port.wait_q),
        .port_hold (dut.u_tage.g_table[0].u_port.hold_q),
        .port_idx  (dut.u_tage.g_table[0].u_port.idx_view),
        .pending   (dut.pend_q[3]),
        .queue_head(dut.head_q),
        .done      (dut.done[3]),
        .done_idx  (dut.done_idx[3]),
        .complete  (dut.u_checker.complete[3]),
        .fifo_count(dut.u_checker.fifo_count_q[3]),
        .fifo_head (dut.u_checker.fifo_head_q[3]),
        .fifo_rows (dut.u_checker.fifo_row_q[3]),
        .starve    (dut.u_checker.starve_q[3]),
        .hold_due  (dut.u_checker.hold_due_q[3])
    );
  end

  if (LinkArrays[4]) begin : g_link_tage1
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_tage1 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_tage.g_table[1].u_port.count_q),
        .port_head (dut.u_tage.g_table[1].u_port.head_q),
        .port_rows (dut.u_tage.g_table[1].u_port.row_view),
        .port_wait (dut.u_tage.g_table[1].u_port.wait_q),
        .port_hold (dut.u_tage.g_table[1].u_port.hold_q),
        .port_idx  (dut.u_tage.g_table[1].u_port.idx_view),
        .pending   (dut.pend_q[4]),
        .queue_head(dut.head_q),
        .done      (dut.done[4]),
        .done_idx  (dut.done_idx[4]),
        .complete  (dut.u_checker.complete[4]),
        .fifo_count(dut.u_checker.fifo_count_q[4]),
        .fifo_head (dut.u_checker.fifo_head_q[4]),
        .fifo_rows (dut.u_checker.fifo_row_q[4]),
        .starve    (dut.u_checker.starve_q[4]),
        .hold_due  (dut.u_checker.hold_due_q[4])
    );
  end

  if (LinkArrays[5]) begin : g_link_tage2
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_tage2 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_tage.g_table[2].u_port.count_q),
        .port_head (dut.u_tage.g_table[2].u_port.head_q),
        .port_rows (dut.u_tage.g_table[2].u_port.row_view),
        .port_wait (dut.u_tage.g_table[2].u_port.wait_q),
        .port_hold (dut.u_tage.g_table[2].u_port.hold_q),
        .port_idx  (dut.u_tage.g_table[2].u_port.idx_view),
        .pending   (dut.pend_q[5]),
        .queue_head(dut.head_q),
        .done      (dut.done[5]),
        .done_idx  (dut.done_idx[5]),
        .complete  (dut.u_checker.complete[5]),
        .fifo_count(dut.u_checker.fifo_count_q[5]),
        .fifo_head (dut.u_checker.fifo_head_q[5]),
        .fifo_rows (dut.u_checker.fifo_row_q[5]),
        .starve    (dut.u_checker.starve_q[5]),
        .hold_due  (dut.u_checker.hold_due_q[5])
    );
  end

  if (LinkArrays[6]) begin : g_link_tage3
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_tage3 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_tage.g_table[3].u_port.count_q),
        .port_head (dut.u_tage.g_table[3].u_port.head_q),
        .port_rows (dut.u_tage.g_table[3].u_port.row_view),
        .port_wait (dut.u_tage.g_table[3].u_port.wait_q),
        .port_hold (dut.u_tage.g_table[3].u_port.hold_q),
        .port_idx  (dut.u_tage.g_table[3].u_port.idx_view),
        .pending   (dut.pend_q[6]),
        .queue_head(dut.head_q),
        .done      (dut.done[6]),
        .done_idx  (dut.done_idx[6]),
        .complete  (dut.u_checker.complete[6]),
        .fifo_count(dut.u_checker.fifo_count_q[6]),
        .fifo_head (dut.u_checker.fifo_head_q[6]),
        .fifo_rows (dut.u_checker.fifo_row_q[6]),
        .starve    (dut.u_checker.starve_q[6]),
        .hold_due  (dut.u_checker.hold_due_q[6])
    );
  end

  if (LinkArrays[7]) begin : g_link_tage4
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_tage4 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_tage.g_table[4].u_port.count_q),
        .port_head (dut.u_tage.g_table[4].u_port.head_q),
        .port_rows (dut.u_tage.g_table[4].u_port.row_view),
        .port_wait (dut.u_tage.g_table[4].u_port.wait_q),
        .port_hold (dut.u_tage.g_table[4].u_port.hold_q),
        .port_idx  (dut.u_tage.g_table[4].u_port.idx_view),
        .pending   (dut.pend_q[7]),
        .queue_head(dut.head_q),
        .done      (dut.done[7]),
        .done_idx  (dut.done_idx[7]),
        .complete  (dut.u_checker.complete[7]),
        .fifo_count(dut.u_checker.fifo_count_q[7]),
        .fifo_head (dut.u_checker.fifo_head_q[7]),
        .fifo_rows (dut.u_checker.fifo_row_q[7]),
        .starve    (dut.u_checker.starve_q[7]),
        .hold_due  (dut.u_checker.hold_due_q[7])
    );
  end

  if (LinkArrays[8]) begin : g_link_tage5
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(9)
    ) u_link_tage5 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_tage.g_table[5].u_port.count_q),
        .port_head (dut.u_tage.g_table[5].u_port.head_q),
        .port_rows (dut.u_tage.g_table[5].u_port.row_view),
        .port_wait (dut.u_tage.g_table[5].u_port.wait_q),
        .port_hold (dut.u_tage.g_table[5].u_port.hold_q),
        .port_idx  (dut.u_tage.g_table[5].u_port.idx_view),
        .pending   (dut.pend_q[8]),
        .queue_head(dut.head_q),
        .done      (dut.done[8]),
        .done_idx  (dut.done_idx[8]),
        .complete  (dut.u_checker.complete[8]),
        .fifo_count(dut.u_checker.fifo_count_q[8]),
        .fifo_head (dut.u_checker.fifo_head_q[8]),
        .fifo_rows (dut.u_checker.fifo_row_q[8]),
        .starve    (dut.u_checker.starve_q[8]),
        .hold_due  (dut.u_checker.hold_due_q[8])
    );
  end

  if (LinkArrays[9]) begin : g_link_itt0
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(8)
    ) u_link_itt0 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_itt.g_table[0].u_port.count_q),
        .port_head (dut.u_itt.g_table[0].u_port.head_q),
        .port_rows (dut.u_itt.g_table[0].u_port.row_view),
        .port_wait (dut.u_itt.g_table[0].u_port.wait_q),
        .port_hold (dut.u_itt.g_table[0].u_port.hold_q),
        .port_idx  (dut.u_itt.g_table[0].u_port.idx_view),
        .pending   (dut.pend_q[9]),
        .queue_head(dut.head_q),
        .done      (dut.done[9]),
        .done_idx  (dut.done_idx[9]),
        .complete  (dut.u_checker.complete[9]),
        .fifo_count(dut.u_checker.fifo_count_q[9]),
        .fifo_head (dut.u_checker.fifo_head_q[9]),
        .fifo_rows (dut.u_checker.fifo_row_q[9]),
        .starve    (dut.u_checker.starve_q[9]),
        .hold_due  (dut.u_checker.hold_due_q[9])
    );
  end

  if (LinkArrays[10]) begin : g_link_itt1
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(8)
    ) u_link_itt1 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_itt.g_table[1].u_port.count_q),
        .port_head (dut.u_itt.g_table[1].u_port.head_q),
        .port_rows (dut.u_itt.g_table[1].u_port.row_view),
        .port_wait (dut.u_itt.g_table[1].u_port.wait_q),
        .port_hold (dut.u_itt.g_table[1].u_port.hold_q),
        .port_idx  (dut.u_itt.g_table[1].u_port.idx_view),
        .pending   (dut.pend_q[10]),
        .queue_head(dut.head_q),
        .done      (dut.done[10]),
        .done_idx  (dut.done_idx[10]),
        .complete  (dut.u_checker.complete[10]),
        .fifo_count(dut.u_checker.fifo_count_q[10]),
        .fifo_head (dut.u_checker.fifo_head_q[10]),
        .fifo_rows (dut.u_checker.fifo_row_q[10]),
        .starve    (dut.u_checker.starve_q[10]),
        .hold_due  (dut.u_checker.hold_due_q[10])
    );
  end

  if (LinkArrays[11]) begin : g_link_itt2
    ol_update_port_link #(
        .Depth  (Depth),
        .RowBits(8)
    ) u_link_itt2 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .port_count(dut.u_itt.g_table[2].u_port.count_q),
        .port_head (dut.u_itt.g_table[2].u_port.head_q),
        .port_rows (dut.u_itt.g_table[2].u_port.row_view),
        .port_wait (dut.u_itt.g_table[2].u_port.wait_q),
        .port_hold (dut.u_itt.g_table[2].u_port.hold_q),
        .port_idx  (dut.u_itt.g_table[2].u_port.idx_view),
        .pending   (dut.pend_q[11]),
        .queue_head(dut.head_q),
        .done      (dut.done[11]),
        .done_idx  (dut.done_idx[11]),
        .complete  (dut.u_checker.complete[11]),
        .fifo_count(dut.u_checker.fifo_count_q[11]),
        .fifo_head (dut.u_checker.fifo_head_q[11]),
        .fifo_rows (dut.u_checker.fifo_row_q[11]),
        .starve    (dut.u_checker.starve_q[11]),
        .hold_due  (dut.u_checker.hold_due_q[11])
    );
  end
`endif

`ifdef OL_FORMAL_QUEUE
  // Take the engines' completions as the per-array proofs show them: each is the completion
  // seen at the array's port, and it names the oldest queue entry with work on the array
  localparam int unsigned QueueIdxBits = $clog2(Depth);
  localparam int unsigned Arrays = 3 + TageTables + IttageTables;

  function automatic logic [QueueIdxBits-1:0] age_of(logic [QueueIdxBits-1:0] position);
    return position - dut.head_q;
  endfunction

  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      assume (dut.done[a] == dut.u_checker.complete[a]);
      if (dut.done[a]) begin
        assume (dut.pend_q[a][dut.done_idx[a]]);
        for (int i = 0; i < Depth; i++) begin
          if (dut.pend_q[a][i]) assume (age_of(QueueIdxBits'(i)) >= age_of(dut.done_idx[a]));
        end
      end
    end
  end

  // Tie the checker's places and entries to the queue positions
  logic entries_match;

  always_comb begin
    logic [QueueIdxBits:0] older;
    logic earlier;
    entries_match = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (dut.u_checker.held_q[i] != dut.live[i]) entries_match = 1'b0;
      if (dut.live[i] && dut.u_checker.ctx_q[i] != dut.ctx_q[i]) entries_match = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        earlier = age_of(QueueIdxBits'(j)) < age_of(QueueIdxBits'(i));
        if (dut.live[i] && dut.live[j] && dut.u_checker.older_q[i][j] != earlier) begin
          entries_match = 1'b0;
        end
      end
      for (int a = 0; a < Arrays; a++) begin
        if (dut.u_checker.pend_q[i][a] != dut.pend_q[a][i]) entries_match = 1'b0;
        older = '0;
        for (int j = 0; j < Depth; j++) begin
          if (dut.pend_q[a][j] && age_of(QueueIdxBits'(j)) < age_of(QueueIdxBits'(i))) begin
            older += 1'b1;
          end
        end
        if (dut.pend_q[a][i] && dut.u_checker.ahead_q[i][a] != older) entries_match = 1'b0;
      end
    end
  end

  QueueInRange_A :
  assert property (@(posedge clk_i) !rst_ni || dut.count_q <= (QueueIdxBits + 1)'(Depth));

  PendingOnlyLive_A :
  assert property (@(posedge clk_i) !rst_ni || (dut.busy & ~dut.live) == '0);

  EntriesMatch_A :
  assert property (@(posedge clk_i) !rst_ni || entries_match);
`endif

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_ni);

  // Return every granted training read in the next cycle
  logic btb_read_q;
  btb_set_t btb_read_set_q;
  logic bim_read_q;
  sram_row_t bim_read_row_q;
  logic [TageTables-1:0] tage_read_q;
  tage_row_t [TageTables-1:0] tage_read_row_q;
  logic sc_read_q;
  sram_row_t sc_read_row_q;
  logic [IttageTables-1:0] itt_read_q;
  itt_row_t [IttageTables-1:0] itt_read_row_q;

  always_ff @(posedge clk_i) begin
    btb_read_q <= btb_req.valid && !btb_req.write && btb_rsp_i.gnt;
    btb_read_set_q <= btb_req.set;
    bim_read_q <= bim_req.valid && !bim_req.write && bim_rsp_i.gnt;
    bim_read_row_q <= bim_req.row;
    sc_read_q <= sc_req.valid && !sc_req.write && sc_rsp_i.gnt;
    sc_read_row_q <= sc_req.row;
    for (int t = 0; t < TageTables; t++) begin
      tage_read_q[t] <= tage_req[t].valid && !tage_req[t].write && tage_rsp_i[t].gnt;
      tage_read_row_q[t] <= tage_req[t].row;
    end
    for (int j = 0; j < IttageTables; j++) begin
      itt_read_q[j] <= itt_req[j].valid && !itt_req[j].write && itt_rsp_i[j].gnt;
      itt_read_row_q[j] <= itt_req[j].row;
    end
  end

  always_comb begin
    if (!first_q && btb_read_q) begin
      assume (btb_rsp_i.rdata_valid && btb_rsp_i.rdata_set == btb_read_set_q);
    end
    if (!first_q && bim_read_q) begin
      assume (bim_rsp_i.rdata_valid && bim_rsp_i.rdata_row == bim_read_row_q);
    end
    if (!first_q && sc_read_q) begin
      assume (sc_rsp_i.rdata_valid && sc_rsp_i.rdata_row == sc_read_row_q);
    end
    for (int t = 0; t < TageTables; t++) begin
      if (!first_q && tage_read_q[t]) begin
        assume (tage_rsp_i[t].rdata_valid && tage_rsp_i[t].rdata_row == tage_read_row_q[t]);
      end
    end
    for (int j = 0; j < IttageTables; j++) begin
      if (!first_q && itt_read_q[j]) begin
        assume (itt_rsp_i[j].rdata_valid && itt_rsp_i[j].rdata_row == itt_read_row_q[j]);
      end
    end
  end

  // Send decode updates that add a branch
  always_comb if (decode_valid_i) assume (decode_i.new_valid);

  // Leave the unchecked outputs open
  logic unused_outputs;
  assign unused_outputs = ^{region_upper, region_ctx, empty};

endmodule
