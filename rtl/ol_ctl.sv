// Control, CSR registers and counters

module ol_ctl
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type csr_req_t = ol_csr_req_t,
    parameter type csr_rsp_t = ol_csr_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR port
    input  logic     csr_req_valid_i,
    output logic     csr_req_ready_o,
    input  csr_req_t csr_req_i,
    output logic     csr_rsp_valid_o,
    input  logic     csr_rsp_ready_i,
    output csr_rsp_t csr_rsp_o,

    // Back-end redirects taken
    input logic         redir_fire_i,
    input ol_redirect_t redir_i,

    // Pipeline and queue state
    input logic              pred_idle_i,
    input logic              update_empty_i,
    input logic [CtxIds-1:0] ftq_ctx_in_use_i,
    input logic [CtxIds-1:0] update_ctx_in_use_i,

    // Control outputs
    output ol_enable_t      enable_o,
    output logic            ready_o,
    output logic            hold_o,
    output ol_sweep_t       sweep_o,
    output ol_struct_mask_t clear_o,
    output ol_struct_mask_t discard_o,
    output ctx_id_t         ctx_o,
    output logic            reclaim_o,
    output ctx_id_t         reclaim_ctx_o,
    output logic            lpbuf_stop_o,
    output ol_struct_mask_t clk_en_o,

    // Counted events
    input ol_events_t events_i
);

  localparam int unsigned SweepRows = Cfg.sram_rows;
  localparam int unsigned MapEntries = Cfg.ctx_ids;
  localparam int unsigned CtrlBits = 10;
  localparam int unsigned FlushBits = 8;
  localparam int unsigned Counters = 26;
  localparam int unsigned CounterIdxBits = $clog2(Counters);

  // Register addresses
  localparam logic [11:0] AddrCtrl = 12'h000;
  localparam logic [11:0] AddrFlush = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrCountClear = 12'h018;
  localparam logic [11:0] AddrCounterBase = 12'h100;

  localparam logic [CtrlBits-1:0] CtrlReset = 10'h3FF;

  // Enables whose clearing ends a loop-buffer lock, all but FILTER and WAYPRED
  localparam logic [CtrlBits-1:0] CtrlLockEnd = 10'h0FF;

  // Arrays swept for a reclaimed context ID
  localparam ol_struct_mask_t ReclaimMask = '{btb: 1'b1, ittage: 1'b1, default: 1'b0};

  typedef logic [$clog2(SweepRows)-1:0] row_t;
  typedef logic [CtrlBits-1:0] ctrl_t;
  typedef logic [MapEntries-1:0] ctx_mask_t;

  typedef enum logic [2:0] {
    SeqReset,
    SeqRun,
    SeqDrain,
    SeqClear,
    SeqSweep
  } seq_state_t;

  // Map CSR bit order onto the structure mask
  function automatic ol_struct_mask_t mask_of_bits(logic [FlushBits-1:0] bits);
    ol_struct_mask_t mask;
    mask.ubtb = bits[0];
    mask.btb = bits[1];
    mask.tage = bits[2];
    mask.sc = bits[3];
    mask.loop = bits[4];
    mask.ittage = bits[5];
    mask.ras = bits[6];
    mask.lpbuf = bits[7];
    return mask;
  endfunction

  function automatic ol_enable_t enable_of_bits(ctrl_t bits);
    ol_enable_t enable;
    enable.ubtb = bits[0];
    enable.btb = bits[1];
    enable.tage = bits[2];
    enable.sc = bits[3];
    enable.loop = bits[4];
    enable.ittage = bits[5];
    enable.ras = bits[6];
    enable.lpbuf = bits[7];
    enable.filter = bits[8];
    enable.waypred = bits[9];
    return enable;
  endfunction

  function automatic ctx_id_t encode_lowest(ctx_mask_t mask);
    ctx_id_t id;
    id = '0;
    for (int i = MapEntries - 1; i >= 0; i--) begin
      if (mask[i]) begin
        id = ctx_id_t'(i);
      end
    end
    return id;
  endfunction

  // Register state
  ctrl_t ctrl_q;
  logic rsp_valid_q;
  csr_rsp_t rsp_q;

  // Sequencer state
  seq_state_t seq_q;
  seq_state_t seq_d;
  row_t row_q;
  logic phase_q;
  logic sweep_done;
  ol_struct_mask_t mask_q;
  ol_struct_mask_t active_mask;
  logic reclaim_q;
  logic ready_q;
  logic ubtb_on_q;

  // Context map state
  logic ctx_pend_q;
  ol_ctx_t ctx_key_q;
  ctx_mask_t map_valid_q;
  ol_ctx_t map_key_q[MapEntries];
  logic [MapEntries-1:0][MapEntries-1:0] newer_q;
  ctx_id_t ctx_q;
  ctx_id_t victim_q;
  ol_ctx_t reclaim_key_q;

  // CSR decode
  logic csr_fire;
  logic addr_aligned;
  logic is_ctrl;
  logic is_flush;
  logic is_status;
  logic is_count_clear;
  logic is_counter;
  logic [CounterIdxBits-1:0] counter_idx;
  logic [CounterIdxBits-1:0] counter_sel;
  logic csr_err;
  logic [63:0] csr_rdata;
  logic [63:0] counter_value;
  logic ctrl_write;
  logic ctrl_clears;
  logic flush_write;
  logic count_clear;
  ol_struct_mask_t flush_mask;
  logic flush_start;
  logic busy;

  // Context lookup
  ol_ctx_t redir_key;
  ctx_mask_t map_hit_vec;
  logic map_hit;
  ctx_id_t map_hit_id;
  logic map_free;
  ctx_id_t map_free_id;
  ctx_mask_t eligible;
  ctx_mask_t victim_vec;
  logic victim_found;
  ctx_id_t victim_id;
  logic ctx_lookup;
  logic ctx_assign;
  ctx_id_t ctx_assign_id;
  logic reclaim_start;
  logic reclaim_done;
  logic touch;
  ctx_id_t touch_id;

  // ---------------------------------------------------------------------------------------------
  // CSR access

  assign csr_req_ready_o = seq_q == SeqRun && !rsp_valid_q;
  assign csr_fire = csr_req_valid_i && csr_req_ready_o;

  // Decode the address
  assign addr_aligned = csr_req_i.addr[2:0] == 3'b000;
  assign is_ctrl = csr_req_i.addr == AddrCtrl;
  assign is_flush = csr_req_i.addr == AddrFlush;
  assign is_status = csr_req_i.addr == AddrStatus;
  assign is_count_clear = csr_req_i.addr == AddrCountClear;
  assign counter_idx = csr_req_i.addr[CounterIdxBits+2:3];
  assign is_counter = addr_aligned && csr_req_i.addr[11:8] == AddrCounterBase[11:8] &&
      int'(counter_idx) < Counters;
  assign counter_sel = is_counter ? counter_idx : '0;

  // Refuse unmapped, read-only and misaligned accesses
  always_comb begin
    if (csr_req_i.write) begin
      csr_err = !(is_ctrl || is_flush || is_count_clear);
    end else begin
      csr_err = !(is_ctrl || is_flush || is_status || is_count_clear || is_counter);
    end
  end

  assign ctrl_write  = csr_fire && csr_req_i.write && is_ctrl;
  assign flush_write = csr_fire && csr_req_i.write && is_flush;
  assign count_clear = csr_fire && csr_req_i.write && is_count_clear && csr_req_i.wdata[0];
  assign flush_mask  = mask_of_bits(csr_req_i.wdata[FlushBits-1:0]);
  assign flush_start = flush_write && flush_mask != '0;

  // Select read data
  always_comb begin
    csr_rdata = '0;
    if (!csr_req_i.write) begin
      if (is_ctrl) begin
        csr_rdata = 64'(ctrl_q);
      end else if (is_status) begin
        csr_rdata = 64'({ctx_q, 3'b000, busy});
      end else if (is_counter) begin
        csr_rdata = counter_value;
      end
    end
  end

  // Register the response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (csr_fire) begin
        rsp_valid_q <= 1'b1;
        rsp_q.rdata <= csr_rdata;
        rsp_q.err   <= csr_err;
      end else if (csr_rsp_ready_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  assign csr_rsp_valid_o = rsp_valid_q;
  assign csr_rsp_o = rsp_q;

  // Update the control register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= CtrlReset;
    end else if (ctrl_write) begin
      ctrl_q <= csr_req_i.wdata[CtrlBits-1:0];
    end
  end

  assign ctrl_clears = ctrl_write && (ctrl_q & ~csr_req_i.wdata[CtrlBits-1:0] & CtrlLockEnd) != '0;

  assign enable_o = enable_of_bits(ctrl_q);

  // ---------------------------------------------------------------------------------------------
  // Sweeps and flushes

  // A context sweep spends a read and a write cycle on each row
  assign sweep_done = phase_q || !reclaim_q;

  // Name the structures of the running flush or reclaim
  assign active_mask = reclaim_q ? ReclaimMask : mask_q;

  // Step through drain, discard, clear and sweep
  always_comb begin
    seq_d = seq_q;
    reclaim_done = 1'b0;
    case (seq_q)
      SeqReset: begin
        if (row_q == row_t'(SweepRows - 1)) begin
          seq_d = SeqRun;
        end
      end
      SeqRun: begin
        if (flush_start || reclaim_start) begin
          seq_d = SeqDrain;
        end
      end
      SeqDrain: begin
        if (pred_idle_i) begin
          seq_d = SeqClear;
        end
      end
      SeqClear: begin
        if (active_mask.btb || active_mask.tage || active_mask.sc || active_mask.ittage) begin
          seq_d = SeqSweep;
        end else begin
          seq_d = SeqRun;
        end
      end
      SeqSweep: begin
        if (row_q == row_t'(SweepRows - 1)) begin
          if (sweep_done) begin
            seq_d = SeqRun;
            reclaim_done = reclaim_q;
          end
        end
      end
      default: begin
        seq_d = SeqRun;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqReset;
      row_q <= '0;
      phase_q <= 1'b0;
      mask_q <= '0;
      reclaim_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      seq_q <= seq_d;
      if (seq_q == SeqReset || seq_q == SeqSweep) begin
        if (reclaim_q && !phase_q) begin
          phase_q <= 1'b1;
        end else begin
          phase_q <= 1'b0;
          row_q   <= row_q + row_t'(1);
        end
      end
      if (seq_q == SeqReset && seq_d == SeqRun) begin
        ready_q <= 1'b1;
      end
      if (flush_start) begin
        mask_q <= flush_mask;
        reclaim_q <= 1'b0;
      end else if (reclaim_start) begin
        // Discard and clear nothing, because no queued update and no block carries the ID
        mask_q <= '0;
        reclaim_q <= 1'b1;
      end else if (seq_d == SeqRun) begin
        reclaim_q <= 1'b0;
      end
    end
  end

  assign ready_o = ready_q;
  assign hold_o = seq_q != SeqRun || ctx_pend_q;

  // Discard queued work in the first cycle the pipeline is found empty
  assign discard_o = seq_q == SeqDrain && pred_idle_i ? mask_q : '0;
  assign clear_o = seq_q == SeqClear ? mask_q : '0;
  assign reclaim_o = seq_q == SeqClear && reclaim_q;
  assign reclaim_ctx_o = victim_q;

  // End the loop-buffer lock on every flush command, every reclaim and every cleared enable
  // A CTRL write ends it in its own cycle, so that no block is replayed under the new value.
  // FILTER and WAYPRED change no prediction and leave the lock alone.
  assign lpbuf_stop_o = seq_q == SeqClear || ctrl_clears;

  always_comb begin
    sweep_o.valid = seq_q == SeqReset || seq_q == SeqSweep;
    sweep_o.mask = seq_q == SeqReset ? '1 : active_mask;
    sweep_o.row = row_q;
    sweep_o.ctx_only = reclaim_q;
    sweep_o.phase = phase_q;
    sweep_o.ctx = victim_q;
  end

  // Report busy until prediction resumes, a plain lookup cycle aside
  assign busy = seq_q != SeqRun || (ctx_pend_q && !map_hit && !map_free);

  // ---------------------------------------------------------------------------------------------
  // Clock enables

  // Remember whether the micro-BTB was on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ubtb_on_q <= 1'b1;
    end else begin
      ubtb_on_q <= enable_o.ubtb && enable_o.btb;
    end
  end

  // Open the clock of every structure that is being reset, drained, cleared or swept
  // Each unit adds its own accesses and settling cycles at its gate, so that the late access
  // events never leave the unit. The micro-BTB also takes one edge after its disable, which
  // invalidates every entry.
  always_comb begin
    clk_en_o = '0;
    if (seq_q == SeqReset) begin
      clk_en_o = '1;
    end else if (seq_q != SeqRun) begin
      clk_en_o = active_mask;
    end
    clk_en_o.ubtb = clk_en_o.ubtb || clk_en_o.btb || (ubtb_on_q && !(enable_o.ubtb && enable_o.btb));
  end

  // ---------------------------------------------------------------------------------------------
  // Context map

  // Key machine mode by privilege alone
  always_comb begin
    redir_key = redir_i.ctx;
    if (redir_i.ctx.priv == PrivMachine) begin
      redir_key.asid = '0;
    end
  end

  // Look up the pending key
  always_comb begin
    for (int i = 0; i < MapEntries; i++) begin
      map_hit_vec[i] = map_valid_q[i] && map_key_q[i] == ctx_key_q;
    end
  end

  assign map_hit = |map_hit_vec;
  assign map_hit_id = encode_lowest(map_hit_vec);
  assign map_free = !(&map_valid_q);
  assign map_free_id = encode_lowest(~map_valid_q);

  // Pick the least recently used ID that nothing in flight carries, never the current one
  always_comb begin
    eligible = map_valid_q & ~(ftq_ctx_in_use_i | update_ctx_in_use_i);
    eligible[ctx_q] = 1'b0;
  end

  always_comb begin
    for (int i = 0; i < MapEntries; i++) begin
      victim_vec[i] = eligible[i];
      for (int j = 0; j < MapEntries; j++) begin
        if (j != i && eligible[j] && !newer_q[j][i]) begin
          victim_vec[i] = 1'b0;
        end
      end
    end
  end

  assign victim_found = |victim_vec;
  assign victim_id = encode_lowest(victim_vec);

  // Resolve the pending key when no flush is running
  assign ctx_lookup = ctx_pend_q && seq_q == SeqRun;
  assign reclaim_start = ctx_lookup && !map_hit && !map_free && victim_found && !flush_start;
  assign ctx_assign = ctx_lookup && (map_hit || map_free);
  assign ctx_assign_id = map_hit ? map_hit_id : map_free_id;
  assign touch = ctx_assign || reclaim_done;
  assign touch_id = reclaim_done ? victim_q : ctx_assign_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_pend_q <= 1'b0;
      ctx_key_q <= '0;
      victim_q <= '0;
      reclaim_key_q <= '0;
    end else begin
      if (redir_fire_i) begin
        ctx_pend_q <= 1'b1;
        ctx_key_q  <= redir_key;
      end else if (ctx_assign || reclaim_start) begin
        ctx_pend_q <= 1'b0;
      end
      if (reclaim_start) begin
        victim_q <= victim_id;
        reclaim_key_q <= ctx_key_q;
      end
    end
  end

  // Write map entries, the reset context holds ID 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= ctx_mask_t'(1);
      for (int i = 0; i < MapEntries; i++) begin
        map_key_q[i] <= '0;
      end
      map_key_q[0] <= '{priv: PrivMachine, asid: '0};
      ctx_q <= '0;
    end else begin
      if (reclaim_done) begin
        map_valid_q[victim_q] <= 1'b1;
        map_key_q[victim_q] <= reclaim_key_q;
        ctx_q <= victim_q;
      end else if (ctx_assign) begin
        map_valid_q[ctx_assign_id] <= 1'b1;
        map_key_q[ctx_assign_id] <= ctx_key_q;
        ctx_q <= ctx_assign_id;
      end
    end
  end

  assign ctx_o = ctx_q;

  // Keep the use order, newer_q[i][j] set when i was used after j
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MapEntries; i++) begin
        for (int j = 0; j < MapEntries; j++) begin
          newer_q[i][j] <= i < j;
        end
      end
    end else if (touch) begin
      for (int i = 0; i < MapEntries; i++) begin
        if (ctx_id_t'(i) != touch_id) begin
          newer_q[touch_id][i] <= 1'b1;
          newer_q[i][touch_id] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters

  ol_ctl_counters #(
      .Counters(Counters)
  ) u_counters (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(events_i),
      .clear_i (count_clear),
      .sel_i   (counter_sel),
      .value_o (counter_value)
  );

  // The flush discards queued updates instead of waiting for them, and only the context of a
  // redirect is used here
  logic unused_inputs;
  assign unused_inputs = ^{update_empty_i, redir_i.id, redir_i.off, redir_i.rvc, redir_i.kind,
                           redir_i.taken, redir_i.cut_before, redir_i.target, redir_i.cause};

  // ---------------------------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  ResponseHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   csr_rsp_valid_o && !csr_rsp_ready_i |=> csr_rsp_valid_o && $stable(
      csr_rsp_o
  ));

  ResponseNextCycle_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_fire |=> csr_rsp_valid_o);

  SweepHolds_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_o.valid |-> hold_o);

  ReadyAfterReset_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_o |-> seq_q == SeqReset);

  PhaseOnlyInReclaim_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_o.phase |-> sweep_o.ctx_only);

  ReclaimSparesCurrent_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_q |-> victim_q != ctx_q);

  InvalidateBeforeSweep_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reclaim_o |=> sweep_o.valid && sweep_o.ctx_only &&
                   sweep_o.row == '0 && !sweep_o.phase);

  InvalidateOnEmptyPipeline_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reclaim_o |-> hold_o);

  CurrentIdMapped_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_valid_q[ctx_q]);

  VictimNotInUse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reclaim_q |-> !ftq_ctx_in_use_i[victim_q] && !update_ctx_in_use_i[victim_q]);

  // Every valid key is held by one ID only
  logic map_duplicate;
  always_comb begin
    map_duplicate = 1'b0;
    for (int i = 0; i < MapEntries; i++) begin
      for (int j = i + 1; j < MapEntries; j++) begin
        if (map_valid_q[i] && map_valid_q[j] && map_key_q[i] == map_key_q[j]) begin
          map_duplicate = 1'b1;
        end
      end
    end
  end

  // Enables 0 to 7 that a CTRL write clears
  logic enables_cleared;
  assign enables_cleared = (ctrl_q[FlushBits-1:0] & ~csr_req_i.wdata[FlushBits-1:0]) != '0;

  LockEndsOnClear_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_q == SeqClear |-> lpbuf_stop_o);

  LockEndsOnCtrlClear_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_write && enables_cleared |->
                   lpbuf_stop_o);

  LockKeptOnFilterBits_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_write && !enables_cleared |->
                   !lpbuf_stop_o);

  MapKeysUnique_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !map_duplicate);
`endif

endmodule
