// Context reclaim testbench

module tb_ctx;
  import ol_pkg::*;

  localparam int unsigned ResetSweepCycles = SramRows;
  localparam int unsigned ContextSweepCycles = 2 * SramRows;
  localparam int unsigned Timeout = 4000;
  localparam logic [11:0] AddrFlush = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrCountClear = 12'h018;
  localparam logic [11:0] AddrCounterBase = 12'h100;
  localparam int unsigned Counters = 26;
  localparam int unsigned CounterCycles = 4000;
  localparam logic [Counters-1:0] LateCounters = 26'h0_0030FC;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Control stimulus
  logic csr_req_valid;
  logic csr_req_ready;
  ol_csr_req_t csr_req;
  logic csr_rsp_valid;
  ol_csr_rsp_t csr_rsp;
  logic redir_fire;
  ol_redirect_t redir;
  logic pred_idle;
  logic [CtxIds-1:0] ftq_in_use;
  logic [CtxIds-1:0] update_in_use;

  // Control outputs
  ol_enable_t enable;
  logic ready;
  logic hold;
  ol_sweep_t sweep;
  ol_struct_mask_t clear;
  ol_struct_mask_t discard;
  ctx_id_t ctx;
  logic reclaim;
  ctx_id_t reclaim_ctx;
  ol_struct_mask_t clk_en;

  // BTB ports
  logic btb_rd_valid;
  pc_t btb_rd_pc;
  ctx_id_t btb_rd_ctx;
  ol_btb_rsp_t btb_rsp;
  ol_btb_upd_req_t upd_req;
  ol_btb_upd_rsp_t upd_rsp;
  upper_t region_upper;
  ctx_id_t region_ctx;
  logic region_hit;
  region_idx_t region_idx;
  logic inval_valid;
  btb_set_t inval_set;
  logic region_write;
  logic btb_touch_valid;
  btb_set_t btb_touch_set;
  btb_way_t btb_touch_way;

  // Micro-BTB ports
  logic ubtb_lookup_valid;
  pc_t ubtb_lookup_pc;
  logic ubtb_hit;
  logic ubtb_s3_valid;
  pc_t ubtb_s3_pc;
  ctx_id_t ubtb_s3_ctx;
  btb_set_t ubtb_s3_set;
  btb_way_t ubtb_s3_way;
  blk_desc_t ubtb_s3_desc;

  // Return-stack ports
  logic ras_s3_valid;
  ftq_id_t ras_s3_id;
  ras_op_t ras_s3_op;
  pc_t ras_s3_push;
  logic ras_retire_valid;
  ftq_id_t ras_retire_id;
  pc_t ras_top;

  // Counted events
  // The BTB, bimodal, tagged-table and indirect-table counts leave their units registered, so they
  // reach ol_ctl one cycle after their events, as in ol_bpu.
  ol_events_t events_now;
  ol_events_t events_late_q;
  ol_events_t events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_late_q <= '0;
    end else begin
      events_late_q <= events_now;
    end
  end

  always_comb begin
    events = events_now;
    events.btb_read = events_late_q.btb_read;
    events.btb_write = events_late_q.btb_write;
    events.bim_read = events_late_q.bim_read;
    events.bim_write = events_late_q.bim_write;
    events.tage_read = events_late_q.tage_read;
    events.tage_write = events_late_q.tage_write;
    events.ittage_read = events_late_q.ittage_read;
    events.ittage_write = events_late_q.ittage_write;
  end

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;

  ol_ctl u_ctl (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .csr_req_valid_i    (csr_req_valid),
      .csr_req_ready_o    (csr_req_ready),
      .csr_req_i          (csr_req),
      .csr_rsp_valid_o    (csr_rsp_valid),
      .csr_rsp_ready_i    (1'b1),
      .csr_rsp_o          (csr_rsp),
      .redir_fire_i       (redir_fire),
      .redir_i            (redir),
      .pred_idle_i        (pred_idle),
      .update_empty_i     (1'b1),
      .ftq_ctx_in_use_i   (ftq_in_use),
      .update_ctx_in_use_i(update_in_use),
      .enable_o           (enable),
      .ready_o            (ready),
      .hold_o             (hold),
      .sweep_o            (sweep),
      .clear_o            (clear),
      .discard_o          (discard),
      .ctx_o              (ctx),
      .reclaim_o          (reclaim),
      .reclaim_ctx_o      (reclaim_ctx),
      .lpbuf_stop_o       (),
      .clk_en_o           (clk_en),
      .events_i           (events)
  );

  ol_btb u_btb (
      .clk_i         (clk),
      .clk_en_i      (1'b1),
      .rst_ni        (rst_n),
      .enable_i      (enable.btb),
      .waypred_i     (enable.waypred),
      .filter_i      (enable.filter),
      .clear_i       (clear.btb),
      .sweep_i       (sweep),
      .reclaim_i     (reclaim),
      .reclaim_ctx_i (reclaim_ctx),
      .rd_valid_i    (btb_rd_valid),
      .rd_filtered_i (1'b0),
      .rd_way_i      ('0),
      .rd_pc_i       (btb_rd_pc),
      .rd_ctx_i      (btb_rd_ctx),
      .rsp_o         (btb_rsp),
      .touch_valid_i (btb_touch_valid),
      .touch_set_i   (btb_touch_set),
      .touch_way_i   (btb_touch_way),
      .way_hold_o    (),
      .hold_cancel_i (1'b0),
      .upd_req_i     (upd_req),
      .upd_rsp_o     (upd_rsp),
      .region_upper_i(region_upper),
      .region_ctx_i  (region_ctx),
      .region_hit_o  (region_hit),
      .region_idx_o  (region_idx),
      .region_write_o(region_write),
      .wr_valid_o    (inval_valid),
      .wr_way_o      (),
      .read_count_o  (),
      .write_o       ()
  );

  // The BTB writes the set of its request, as in ol_bpu
  assign inval_set = upd_req.set;

  ol_ubtb u_ubtb (
      .clk_i           (clk),
      .clk_en_i        (1'b1),
      .rst_ni          (rst_n),
      .enable_i        (enable.ubtb && enable.btb),
      .clear_i         (clear.ubtb || clear.btb),
      .ctx_i           (ctx),
      .lookup_valid_i  (ubtb_lookup_valid),
      .lookup_pc_i     (ubtb_lookup_pc),
      .lookup_hit_o    (ubtb_hit),
      .lookup_idx_o    (),
      .lookup_entry_o  (),
      .lookup_stale_o  (),
      .pending_valid_i (1'b0),
      .pending_set_i   ('0),
      .pending_region_i(1'b0),
      .s3_valid_i      (ubtb_s3_valid),
      .s3_pc_i         (ubtb_s3_pc),
      .s3_ctx_i        (ubtb_s3_ctx),
      .s3_btb_hit_i    (1'b1),
      .s3_set_i        (ubtb_s3_set),
      .s3_way_i        (ubtb_s3_way),
      .s3_desc_i       (ubtb_s3_desc),
      .s3_dir_i        ('0),
      .inval_valid_i   (inval_valid),
      .inval_set_i     (inval_set),
      .region_write_i  (region_write),
      .reclaim_i       (reclaim),
      .reclaim_ctx_i   (reclaim_ctx),
      .read_o          (),
      .write_o         ()
  );

  ol_ras u_ras (
      .clk_i          (clk),
      .clk_en_i       (1'b1),
      .rst_ni         (rst_n),
      .enable_i       (enable.ras),
      .clear_i        (clear.ras),
      .ctx_i          (ctx),
      .reclaim_i      (reclaim),
      .reclaim_ctx_i  (reclaim_ctx),
      .top_o          (ras_top),
      .top_ptr_o      (),
      .top_value_o    (),
      .top_ctx_o      (),
      .below_o        (),
      .deep_o         (),
      .s3_valid_i     (ras_s3_valid),
      .s3_id_i        (ras_s3_id),
      .s3_op_i        (ras_s3_op),
      .s3_push_i      (ras_s3_push),
      .backend_valid_i(1'b0),
      .backend_redir_i('0),
      .decode_valid_i (1'b0),
      .decode_redir_i ('0),
      .ovr_s4_i       ('0),
      .flush_i        ('0),
      .restore_pc_o   (),
      .retire_valid_i (ras_retire_valid),
      .retire_id_i    (ras_retire_id)
  );

  // ---------------------------------------------------------------------------------------------
  // Helpers

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Block start of test entry i, with its own set and tag
  function automatic pc_t entry_pc(int unsigned i);
    pc_t pc;
    pc = '0;
    pc[9:1] = 9'(8 * i + 3);
    pc[30:19] = 12'(32'h100 + i);
    return pc;
  endfunction

  function automatic btb_entry_t make_entry(pc_t pc, ctx_id_t id);
    btb_entry_t entry;
    entry = '0;
    entry.tag = btb_tag_of(pc);
    entry.ctx = id;
    entry.len = blk_len_t'(BlockParcels);
    entry.slot[0].valid = 1'b1;
    entry.slot[0].pos = parcel_t'(4);
    entry.slot[0].kind = BR_JAL;
    entry.slot[0].offset = offset_t'(id) + offset_t'(20'h400);
    return entry;
  endfunction

  function automatic ol_ctx_t user_context(int unsigned asid);
    return '{priv: PrivUser, asid: 16'(asid)};
  endfunction

  function automatic upper_t region_upper_of(int unsigned i);
    return upper_t'(32'h100 + i);
  endfunction

  task automatic idle_inputs();
    events_now = '0;
    csr_req_valid = 1'b0;
    csr_req = '0;
    redir_fire = 1'b0;
    redir = '0;
    pred_idle = 1'b1;
    ftq_in_use = '0;
    update_in_use = '0;
    btb_rd_valid = 1'b0;
    btb_rd_pc = '0;
    btb_rd_ctx = '0;
    upd_req = '0;
    region_upper = '0;
    region_ctx = '0;
    ubtb_lookup_valid = 1'b0;
    ubtb_lookup_pc = '0;
    ubtb_s3_valid = 1'b0;
    ubtb_s3_pc = '0;
    ubtb_s3_ctx = '0;
    ubtb_s3_set = '0;
    ubtb_s3_way = '0;
    ubtb_s3_desc = '0;
    btb_touch_valid = 1'b0;
    btb_touch_set = '0;
    btb_touch_way = '0;
    ras_s3_valid = 1'b0;
    ras_s3_id = '0;
    ras_s3_op = RAS_NONE;
    ras_s3_push = '0;
    ras_retire_valid = 1'b0;
    ras_retire_id = '0;
  endtask

  task automatic apply_reset();
    int unsigned cycles;
    rst_n = 1'b0;
    idle_inputs();
    step(3);
    rst_n  = 1'b1;
    cycles = 0;
    while (!ready && cycles < Timeout) begin
      step();
      cycles++;
    end
    check(ready, "control ready after the reset sweep");
    check(cycles == ResetSweepCycles, $sformatf("reset sweep took %0d cycles", cycles));
  endtask

  // Send a back-end redirect into a context, one cycle long
  task automatic send_redirect(input ol_ctx_t key);
    redir = '0;
    redir.ctx = key;
    redir_fire = 1'b1;
    step();
    redir_fire = 1'b0;
  endtask

  // Wait until prediction is released
  task automatic wait_release(output int unsigned cycles);
    cycles = 0;
    while (hold && cycles < Timeout) begin
      step();
      cycles++;
    end
    check(!hold, "prediction released");
  endtask

  // Write one BTB entry through the training port, waiting for the grant
  task automatic btb_write(input btb_set_t set, input btb_entry_t entry, input logic alloc,
                           input btb_way_t way);
    int unsigned cycles;
    upd_req = '0;
    upd_req.valid = 1'b1;
    upd_req.write = 1'b1;
    upd_req.set = set;
    upd_req.alloc = alloc;
    upd_req.way = way;
    upd_req.entry = entry;
    cycles = 0;
    #1;
    while (!upd_rsp.gnt && cycles < Timeout) begin
      step();
      cycles++;
    end
    check(upd_rsp.gnt, "BTB training write granted");
    step();
    upd_req = '0;
  endtask

  // Write a region entry with a BTB entry of the same context
  task automatic btb_write_region(input btb_set_t set, input btb_entry_t entry,
                                  input region_idx_t index, input upper_t upper);
    upd_req = '0;
    upd_req.valid = 1'b1;
    upd_req.write = 1'b1;
    upd_req.set = set;
    upd_req.alloc = 1'b1;
    upd_req.entry = entry;
    upd_req.region_write = 1'b1;
    upd_req.region_idx = index;
    upd_req.region_entry = '{upper: upper, ctx: entry.ctx};
    #1;
    check(upd_rsp.gnt, "region write granted");
    step();
    upd_req = '0;
  endtask

  // Read a BTB set for prediction, return the S2 result
  task automatic btb_read(input pc_t pc, input ctx_id_t id, output ol_btb_rsp_t result);
    btb_rd_valid = 1'b1;
    btb_rd_pc = pc;
    btb_rd_ctx = id;
    step();
    btb_rd_valid = 1'b0;
    result = btb_rsp;
  endtask

  // Fill the micro-BTB from S3 with a copy of the BTB way in ubtb_s3_way
  task automatic ubtb_fill(input pc_t pc, input ctx_id_t id);
    ubtb_s3_valid = 1'b1;
    ubtb_s3_pc = pc;
    ubtb_s3_ctx = id;
    ubtb_s3_set = btb_set_of(pc);
    ubtb_s3_desc = '0;
    ubtb_s3_desc.len = blk_len_t'(BlockParcels);
    step();
    ubtb_s3_valid = 1'b0;
  endtask

  // Push a return address at S3 and retire the block
  task automatic ras_push_commit(input ftq_id_t id, input pc_t value);
    ras_s3_valid = 1'b1;
    ras_s3_id = id;
    ras_s3_op = RAS_PUSH;
    ras_s3_push = value;
    step();
    ras_s3_valid = 1'b0;
    ras_retire_valid = 1'b1;
    ras_retire_id = id;
    step();
    ras_retire_valid = 1'b0;
  endtask

  function automatic int unsigned ubtb_count(ctx_id_t id);
    int unsigned count;
    count = 0;
    for (int i = 0; i < UbtbEntries; i++) begin
      if (u_ubtb.valid_q[i] && u_ubtb.entry_q[i].ctx == id) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sweep monitor

  int unsigned sweep_cycles;
  int unsigned sweep_errors;
  int unsigned reclaim_pulses;
  int unsigned holes;
  sram_row_t expect_row;
  logic expect_phase;
  logic monitor_on;
  logic idle_before;

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      if (reclaim) begin
        reclaim_pulses++;
        if (!idle_before) begin
          sweep_errors++;
        end
      end
      if (sweep.valid && sweep.ctx_only) begin
        if (sweep.row != expect_row || sweep.phase != expect_phase || !sweep.mask.btb ||
            !sweep.mask.ittage || sweep.mask.tage || sweep.ctx != reclaim_ctx || !hold ||
            upd_rsp.gnt) begin
          sweep_errors++;
        end
        sweep_cycles++;
        if (expect_phase) begin
          expect_row = expect_row + sram_row_t'(1);
        end
        expect_phase = !expect_phase;
      end
      if (clear != '0 || discard != '0) begin
        holes++;
      end
    end
    idle_before = pred_idle;
  end

  task automatic monitor_start();
    sweep_cycles = 0;
    sweep_errors = 0;
    reclaim_pulses = 0;
    holes = 0;
    expect_row = '0;
    expect_phase = 1'b0;
    monitor_on = 1'b1;
  endtask

  task automatic monitor_check(input string name);
    monitor_on = 1'b0;
    check(reclaim_pulses == 1, $sformatf("%s: %0d invalidation pulses", name, reclaim_pulses));
    check(sweep_cycles == ContextSweepCycles, $sformatf(
          "%s: context sweep took %0d cycles", name, sweep_cycles));
    check(sweep_errors == 0, $sformatf("%s: %0d bad sweep cycles", name, sweep_errors));
    check(holes == 0, $sformatf("%s: %0d cycles of whole clear or discard", name, holes));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequences

  // Fill the map with sixteen contexts and train every structure under each ID
  task automatic fill_contexts();
    ol_btb_rsp_t result;
    $display("fill: sixteen contexts with BTB, micro-BTB, region and return-stack entries");
    for (int unsigned i = 1; i < CtxIds; i++) begin
      send_redirect(user_context(i));
      step();
      check(ctx == ctx_id_t'(i), $sformatf("context %0d takes ID %0d, got %0d", i, i, ctx));
    end
    for (int unsigned i = 0; i < CtxIds; i++) begin
      btb_write(btb_set_of(entry_pc(i)), make_entry(entry_pc(i), ctx_id_t'(i)), 1'b1, '0);
    end
    btb_write_region(btb_set_of(entry_pc(1)) + btb_set_t'(1), make_entry(entry_pc(1), 4'd1),
                     region_idx_t'(0), region_upper_of(1));
    btb_write_region(btb_set_of(entry_pc(2)) + btb_set_t'(1), make_entry(entry_pc(2), 4'd2),
                     region_idx_t'(1), region_upper_of(2));

    // Fill the micro-BTB after the region writes, which drop every copy
    for (int unsigned i = 0; i < CtxIds; i++) begin
      ubtb_fill(entry_pc(i), ctx_id_t'(i));
    end

    // Leave ID 1 on top of the stack with ID 2 below it
    send_redirect(user_context(2));
    step();
    ras_push_commit(ftq_id_t'(0), pc_t'(38'h22222));
    send_redirect(user_context(1));
    step();
    ras_push_commit(ftq_id_t'(1), pc_t'(38'h11111));
    send_redirect(user_context(3));
    step();
    check(ctx == 4'd3, "context 3 current again");
    for (int unsigned i = 0; i < CtxIds; i++) begin
      btb_read(entry_pc(i), ctx_id_t'(i), result);
      check(result.hit, $sformatf("BTB entry of ID %0d hits before the reclaim", i));
    end
  endtask

  // Reclaim ID 1 for a seventeenth context while a training write waits
  task automatic reclaim_one();
    ol_btb_rsp_t result;
    int unsigned cycles;
    pc_t pending_pc;
    $display("reclaim: ID 1 for a new context, pipeline busy for three cycles");
    ftq_in_use = ~16'h0002;
    monitor_start();
    pred_idle = 1'b0;
    send_redirect(user_context(100));
    check(hold, "prediction held in the lookup cycle");
    step(3);
    check(!reclaim, "no invalidation while the pipeline is busy");
    pred_idle = 1'b1;
    ftq_in_use = '0;

    // Offer a training write of another context during the sweep
    cycles = 0;
    while (!(sweep.valid && sweep.ctx_only) && cycles < Timeout) begin
      step();
      cycles++;
    end
    pending_pc = entry_pc(20);
    btb_write(btb_set_of(pending_pc), make_entry(pending_pc, 4'd2), 1'b1, '0);
    check(!hold, "training write waits for the end of the sweep");
    wait_release(cycles);
    monitor_check("reclaim");
    check(ctx == 4'd1, $sformatf("new context takes ID 1, got %0d", ctx));

    $display("reclaim: check what survived");
    for (int unsigned i = 0; i < CtxIds; i++) begin
      btb_read(entry_pc(i), ctx_id_t'(i), result);
      if (i == 1) begin
        check(!result.hit, "BTB entry of the reclaimed ID misses under its new owner");
      end else begin
        check(result.hit, $sformatf("BTB entry of ID %0d survives", i));
      end
    end
    btb_read(pending_pc, 4'd2, result);
    check(result.hit, "training write held over the sweep lands afterwards");
    check(ubtb_count(4'd1) == 0, "no micro-BTB entry of ID 1 left");
    for (int unsigned i = 0; i < CtxIds; i++) begin
      if (i != 1) begin
        check(ubtb_count(ctx_id_t'(i)) == 1, $sformatf("micro-BTB entry of ID %0d survives", i));
      end
    end
    ubtb_lookup_valid = 1'b1;
    ubtb_lookup_pc = entry_pc(1);
    #1;
    check(!ubtb_hit, "micro-BTB lookup of the new owner misses");
    ubtb_lookup_valid = 1'b0;
    region_upper = region_upper_of(1);
    region_ctx = 4'd1;
    #1;
    check(!region_hit, "region entry of ID 1 no longer matches");
    region_upper = region_upper_of(2);
    region_ctx   = 4'd2;
    #1;
    check(region_hit && region_idx == region_idx_t'(1), "region entry of ID 2 survives");
    check(ras_top == '0, "return-stack top of ID 1 reads zero for its new owner");
    check(u_ras.committed_q[2].value == '0, "committed value of ID 1 zeroed");
    check(u_ras.committed_q[1].value == pc_t'(38'h22222), "committed value of ID 2 kept");
  endtask

  // Grant rules of the training port against a prediction read
  task automatic training_port();
    pc_t pc;
    pc_t other;
    btb_entry_t entry;
    $display("training port: same-set write bypass and read reports");
    pc = entry_pc(5);
    entry = make_entry(pc, 4'd5);
    entry.slot[0].offset = offset_t'(20'hABCDE);

    // Same set: granted, and the read returns the written way
    btb_rd_valid = 1'b1;
    btb_rd_pc = pc;
    btb_rd_ctx = 4'd5;
    upd_req = '0;
    upd_req.valid = 1'b1;
    upd_req.write = 1'b1;
    upd_req.set = btb_set_of(pc);
    upd_req.way = '0;
    upd_req.entry = entry;
    #1;
    check(upd_rsp.gnt, "write to the set being read is granted");
    step();
    btb_rd_valid = 1'b0;
    upd_req = '0;
    #1;
    check(btb_rsp.hit && btb_rsp.way == '0, "prediction read hits the written way");
    check(btb_rsp.desc.slot[0].target[20:1] == 20'hABCDE, "prediction read sees the new target");
    check(upd_rsp.rdata_valid && upd_rsp.rdata_set == btb_set_of(pc),
          "prediction read reported with its set");
    check(upd_rsp.rdata[0] == entry, "reported row holds the written entry");

    // Another set of the same half waits, the other half is granted
    other = pc;
    other[9:1] = pc[9:1] + 9'd1;
    btb_rd_valid = 1'b1;
    btb_rd_pc = pc;
    upd_req.valid = 1'b1;
    upd_req.write = 1'b1;
    upd_req.set = btb_set_of(other);
    upd_req.entry = entry;
    #1;
    check(!upd_rsp.gnt, "write to another set of the half being read waits");
    upd_req.set   = btb_set_of(other) ^ btb_set_t'(9'h100);
    upd_req.write = 1'b0;
    #1;
    check(upd_rsp.gnt, "training read of the other half is granted");
    step();
    btb_rd_valid = 1'b0;
    upd_req = '0;
    #1;
    check(upd_rsp.rdata_valid && upd_rsp.rdata_set == (btb_set_of(other) ^ btb_set_t'(9'h100)),
          "training read reported ahead of the prediction read");
  endtask

  // Micro-BTB inclusion and the pseudo-LRU touch of a filtered hit
  task automatic inclusion();
    pc_t first;
    pc_t second;
    pc_t other;
    btb_set_t set;
    logic [BtbWays-2:0] tree_before;
    int unsigned left;
    $display("inclusion: a BTB write drops every copy of its set, whichever way it names");
    first = entry_pc(6);
    second = first;
    second[30:19] = 12'h3AB;
    other = entry_pc(7);
    set = btb_set_of(first);
    check(btb_set_of(second) == set && btb_set_of(other) != set, "test blocks share one set");
    ubtb_s3_way = btb_way_t'(0);
    ubtb_fill(first, ctx);
    ubtb_s3_way = btb_way_t'(3);
    ubtb_fill(second, ctx);
    ubtb_s3_way = btb_way_t'(1);
    ubtb_fill(other, ctx);
    ubtb_s3_way = '0;
    check(ubtb_count(ctx) == 3, "three copies filled");
    btb_write(set, make_entry(first, ctx), 1'b0, btb_way_t'(2));
    left = 0;
    for (int i = 0; i < UbtbEntries; i++) begin
      if (u_ubtb.valid_q[i] && btb_set_of(u_ubtb.entry_q[i].start) == set) begin
        left++;
      end
    end
    check(left == 0, $sformatf("%0d copies of the written set left", left));
    check(ubtb_count(ctx) == 1, "copy of another set kept");

    $display("inclusion: a region write drops every copy");
    ubtb_fill(first, ctx);
    check(u_ubtb.valid_q != '0, "micro-BTB holds copies before the region write");
    btb_write_region(btb_set_of(entry_pc(9)), make_entry(entry_pc(9), ctx), region_idx_t'(2),
                     region_upper_of(9));
    check(u_ubtb.valid_q == '0, "micro-BTB empty after the region write");

    $display("inclusion: a filtered hit touches its way in the pseudo-LRU tree");
    set = btb_set_of(entry_pc(11));
    tree_before = u_btb.plru_q[set];
    btb_touch_valid = 1'b1;
    btb_touch_set = set;
    btb_touch_way = btb_way_t'(2);
    step();
    btb_touch_valid = 1'b0;
    check(u_btb.plru_q[set] == {1'b1, tree_before[1], 1'b0}, $sformatf(
          "touch of way 2 gives tree %b from %b", u_btb.plru_q[set], tree_before));
    btb_touch_valid = 1'b1;
    btb_touch_way   = btb_way_t'(1);
    step();
    btb_touch_valid = 1'b0;
    check(u_btb.plru_q[set] == 3'b101, $sformatf("touch of way 1 gives tree %b", u_btb.plru_q[set]
          ));
  endtask

  // A redirect during the sweep is looked up after it
  task automatic redirect_during_reclaim();
    int unsigned cycles;
    $display("reclaim: redirect to a mapped context during the sweep");
    monitor_start();
    send_redirect(user_context(101));
    step(40);
    check(sweep.valid && sweep.ctx_only, "context sweep running");
    check(!csr_req_ready, "CSR port closed during the sweep");
    send_redirect(user_context(5));
    wait_release(cycles);
    monitor_check("redirect during reclaim");
    check(ctx == 4'd5, $sformatf("redirect context keeps ID 5, got %0d", ctx));
    send_redirect(user_context(101));
    step();
    check(!hold && ctx == reclaim_ctx, "reclaimed context found in the map");
  endtask

  // A flush command offered during a reclaim starts after it
  task automatic flush_during_reclaim();
    int unsigned cycles;
    logic flushed;
    $display("reclaim: flush command offered during the sweep");
    monitor_start();
    send_redirect(user_context(102));
    step(10);
    csr_req_valid = 1'b1;
    csr_req = '{write: 1'b1, addr: AddrFlush, wdata: 64'h2};
    cycles = 0;
    #1;
    while (!csr_req_ready && cycles < Timeout) begin
      check(!(sweep.valid && !sweep.ctx_only), "no flush sweep inside the reclaim");
      step();
      cycles++;
    end
    check(cycles > ContextSweepCycles - 20, "flush accepted only after the reclaim");
    monitor_check("flush during reclaim");
    step();
    csr_req_valid = 1'b0;
    flushed = 1'b0;
    cycles = 0;
    while (hold && cycles < Timeout) begin
      flushed |= clear.btb;
      step();
      cycles++;
    end
    check(flushed, "BTB flush ran after the reclaim");
  endtask

  // Reset in the middle of a reclaim
  task automatic reset_during_reclaim();
    ol_btb_rsp_t result;
    $display("reset: in the middle of a context sweep");
    send_redirect(user_context(103));
    step(100);
    check(sweep.valid && sweep.ctx_only, "context sweep running before the reset");
    apply_reset();
    check(ctx == '0, "reset context ID 0");
    check(!hold, "prediction free after the reset sweep");

    // Access every port in the first cycle after the sweep
    csr_req_valid = 1'b1;
    csr_req = '{write: 1'b0, addr: AddrStatus, wdata: '0};
    #1;
    check(csr_req_ready, "CSR accepted in the first cycle after the reset sweep");
    btb_read(entry_pc(3), 4'd3, result);
    csr_req_valid = 1'b0;
    check(!result.hit, "BTB empty after the reset");
    check(csr_rsp_valid && csr_rsp.rdata[0] == 1'b0, "STATUS not busy");
  endtask

  // Increments of one cycle's events in counter order
  function automatic void event_increments(input ol_events_t ev,
                                           output longint unsigned inc[Counters]);
    inc = '{
        64'(ev.ubtb_read),
        64'(ev.ubtb_write),
        64'(ev.btb_read),
        64'(ev.btb_write),
        64'(ev.bim_read),
        64'(ev.bim_write),
        64'(ev.tage_read),
        64'(ev.tage_write),
        64'(ev.sc_read),
        64'(ev.sc_write),
        64'(ev.loop_read),
        64'(ev.loop_write),
        64'(ev.ittage_read),
        64'(ev.ittage_write),
        64'(ev.fetch_req),
        64'(ev.lpbuf_insns),
        64'(ev.override_s3),
        64'(ev.override_s4),
        64'(ev.mispredict_decode),
        64'(ev.mispredict_cond),
        64'(ev.mispredict_indirect),
        64'(ev.mispredict_return),
        64'(ev.mispredict_other),
        64'(ev.update_drop),
        64'(ev.commit_insns),
        64'd1
    };
  endfunction

  // Random events of one cycle, each count within its field and its largest real value
  function automatic ol_events_t random_events();
    ol_events_t ev;
    ev = '0;
    ev.ubtb_read = 1'($urandom_range(1));
    ev.ubtb_write = 1'($urandom_range(1));
    ev.btb_read = 4'($urandom_range(8));
    ev.btb_write = 1'($urandom_range(1));
    ev.bim_read = 3'(2 * $urandom_range(1));
    ev.bim_write = 2'(2 * $urandom_range(1));
    ev.tage_read = 4'($urandom_range(12));
    ev.tage_write = 3'($urandom_range(6));
    ev.sc_read = 2'($urandom_range(1));
    ev.sc_write = 1'($urandom_range(1));
    ev.loop_read = 1'($urandom_range(1));
    ev.loop_write = ($bits(ev.loop_write))'($urandom_range(LoopEntries));
    ev.ittage_read = 3'($urandom_range(3));
    ev.ittage_write = 2'($urandom_range(3));
    ev.fetch_req = 1'($urandom_range(1));
    ev.lpbuf_insns = 3'($urandom_range(4));
    ev.override_s3 = 1'($urandom_range(1));
    ev.override_s4 = 1'($urandom_range(1));
    ev.mispredict_decode = 1'($urandom_range(1));
    ev.mispredict_cond = 1'($urandom_range(1));
    ev.mispredict_indirect = 1'($urandom_range(1));
    ev.mispredict_return = 1'($urandom_range(1));
    ev.mispredict_other = 1'($urandom_range(1));
    ev.update_drop = 2'($urandom_range(2));
    ev.commit_insns = 3'($urandom_range(4));
    return ev;
  endfunction

  // Read every counter at random cycles under random events and clears, and compare each read
  // with the events of the cycles before it
  task automatic event_counters();
    longint unsigned model[Counters];
    longint unsigned inc[Counters];
    longint unsigned last_inc[Counters];
    longint unsigned expected;
    int unsigned wrap_reads;
    logic read_pending;
    logic fire;
    int unsigned index;
    int unsigned reads;
    int unsigned clears;
    $display("tb_ctx: event counters");
    idle_inputs();
    read_pending = 1'b0;
    reads = 0;
    clears = 0;
    wrap_reads = 0;
    expected = '0;
    model = '{default: '0};
    last_inc = '{default: '0};

    // Start from a clear, so that the model owes nothing to the earlier tasks
    csr_req_valid = 1'b1;
    csr_req = '{write: 1'b1, addr: AddrCountClear, wdata: 64'h1};
    #1;
    for (int unsigned i = 0; i < Timeout && !csr_req_ready; i++) begin
      step();
    end
    check(csr_req_ready, "CSR ready for the first counter clear");
    step();
    idle_inputs();

    for (int unsigned cycle = 0; cycle < CounterCycles; cycle++) begin
      // Drive the events and at most one request
      events_now = random_events();
      csr_req_valid = 1'b0;
      if ($urandom_range(99) < 40) begin
        csr_req_valid = 1'b1;
        index = $urandom_range(Counters - 1);

        // Aim most reads at a late counter whose 8-bit low part has wrapped on events that are
        // still on their way
        for (int k = 0; k < Counters; k++) begin
          if (LateCounters[k] && model[k] % 256 < last_inc[k] && $urandom_range(3) != 0) begin
            index = k;
          end
        end
        if ($urandom_range(99) < 3) begin
          csr_req = '{write: 1'b1, addr: AddrCountClear, wdata: 64'h1};
        end else begin
          csr_req = '{write: 1'b0, addr: AddrCounterBase + 12'(8 * index), wdata: '0};
        end
      end
      #1;
      fire = csr_req_valid && csr_req_ready;
      if (fire && !csr_req.write) begin
        expected = model[index];
        reads++;
        wrap_reads += int'(LateCounters[index] && model[index] % 256 < last_inc[index]);
      end

      // Count this cycle's events, which a clear in the same cycle drops
      event_increments(events_now, inc);
      if (fire && csr_req.write) begin
        model = '{default: '0};
        last_inc = '{default: '0};
        clears++;
      end else begin
        for (int k = 0; k < Counters; k++) begin
          model[k] += inc[k];
        end
        last_inc = inc;
      end
      read_pending = fire && !csr_req.write;
      step();
      csr_req_valid = 1'b0;
      if (read_pending) begin
        check(csr_rsp_valid && !csr_rsp.err && csr_rsp.rdata == expected, $sformatf(
              "counter %0d read %0d, expected %0d", index, csr_rsp.rdata, expected));
      end
    end
    idle_inputs();
    $display("tb_ctx: %0d counter reads, %0d of them across a wrap still on its way, %0d clears",
             reads, wrap_reads, clears);
    check(reads > 500 && wrap_reads > 20 && clears > 5, "counter reads, wraps and clears seen");
  endtask

  initial begin
    monitor_on = 1'b0;
    $display("tb_ctx: start");
    apply_reset();
    fill_contexts();
    reclaim_one();
    training_port();
    inclusion();
    redirect_during_reclaim();
    flush_during_reclaim();
    reset_during_reclaim();
    event_counters();
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "tb_ctx failed");
    end
    $finish;
  end

endmodule
