// Loop buffer sequencer testbench

module tb_pred_lpbuf;
  import ol_pkg::*;

  localparam pc_t Top = pc_t'(38'h800);
  localparam int unsigned BodyParcels = OL_CFG.lpbuf_parcels;
  localparam loop_idx_t Entry = loop_idx_t'(3);
  localparam logic [11:0] AddrCtrl = 12'h000;
  localparam logic [11:0] AddrFlush = 12'h008;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Stimulus
  logic enable;
  logic clear;
  ol_flush_t other_flush;
  logic retire_valid;
  ftq_id_t retire_id;
  logic s1_fire;
  lpbuf_blk_t s2_index;
  logic s3_valid;
  logic s3_replay;
  blk_len_t s3_desc_len;
  ol_pred_t s3_pred;
  logic s3_loop_used;
  ol_loop_rsp_t s3_loop;

  // Responses
  logic s1_replay;
  lpbuf_blk_t s1_index;
  ol_pred_t s1_pred;
  blk_desc_t s2_desc;
  logic s3_lock;
  ol_lpbuf_mark_t s3_mark;

  // Control unit, whose lock-end event and CTRL.LPBUF join the driven ones
  logic csr_valid;
  logic csr_ready;
  ol_csr_req_t csr_req;
  logic csr_rsp_valid;
  ol_csr_rsp_t csr_rsp;
  ol_enable_t ctl_enable;
  logic ctl_ready;
  logic ctl_hold;
  logic ctl_stop;

  ol_ctl u_ctl (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .csr_req_valid_i    (csr_valid),
      .csr_req_ready_o    (csr_ready),
      .csr_req_i          (csr_req),
      .csr_rsp_valid_o    (csr_rsp_valid),
      .csr_rsp_ready_i    (1'b1),
      .csr_rsp_o          (csr_rsp),
      .redir_fire_i       (1'b0),
      .redir_i            ('0),
      .pred_idle_i        (1'b1),
      .update_empty_i     (1'b1),
      .ftq_ctx_in_use_i   ('0),
      .update_ctx_in_use_i('0),
      .enable_o           (ctl_enable),
      .ready_o            (ctl_ready),
      .hold_o             (ctl_hold),
      .sweep_o            (),
      .clear_o            (),
      .discard_o          (),
      .ctx_o              (),
      .reclaim_o          (),
      .reclaim_ctx_o      (),
      .lpbuf_stop_o       (ctl_stop),
      .clk_en_o           (),
      .events_i           ('0)
  );

  // Take the lock's own S3 override as the flush unless an older flush is driven
  ol_flush_t flush;
  logic s3_alive;

  always_comb begin
    flush = other_flush;
    if (!other_flush.valid && s3_lock) begin
      flush = '0;
      flush.valid = 1'b1;
      flush.src = SRC_S3;
      flush.next = s3_pred.next;
    end
  end
  assign s3_alive = s3_valid && !(other_flush.valid && other_flush.src != SRC_S3);

  ol_pred_lpbuf u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable && ctl_enable.lpbuf),
      .clear_i       (clear || ctl_stop),
      .flush_i       (flush),
      .flush_other_i (flush.valid && flush.src != SRC_S3),
      .flush_s3_i    (flush.valid && flush.src == SRC_S3),
      .retire_valid_i(retire_valid),
      .retire_id_i   (retire_id),
      .s1_load_i     (s1_fire),
      .s1_replay_o   (s1_replay),
      .s1_index_o    (s1_index),
      .s1_pred_o     (s1_pred),
      .s2_index_i    (s2_index),
      .s2_desc_o     (s2_desc),
      .s3_valid_i    (s3_valid),
      .s3_alive_i    (s3_alive),
      .s3_replay_i   (s3_replay),
      .s3_desc_len_i (s3_desc_len),
      .s3_pred_i     (s3_pred),
      .s3_loop_used_i(s3_loop_used),
      .s3_loop_i     (s3_loop),
      .s3_lock_o     (s3_lock),
      .s3_mark_o     (s3_mark)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Blocks as S3 predicts them

  // Fall-through block with no slot
  function automatic ol_pred_t straight(pc_t start, blk_len_t len);
    ol_pred_t pred;
    pred = '0;
    pred.start = start;
    pred.len = len;
    pred.next = start + pc_t'(len);
    return pred;
  endfunction

  // Block with a conditional slot at pos, taken to target or not
  function automatic ol_pred_t conditional(pc_t start, parcel_t pos, pc_t target, logic taken,
                                           blk_len_t desc_len);
    ol_pred_t pred;
    pred = '0;
    pred.start = start;
    pred.slot[0] = '{valid: 1'b1, pos: pos, kind: BR_COND, rvc: 1'b0, target: target};
    pred.dir = {1'b0, taken};
    pred.hist_cnt = 2'd1;
    pred.hist_bits = {1'b0, taken};
    if (taken) begin
      pred.taken = 1'b1;
      pred.len = blk_len_t'(pos) + blk_len_t'(2);
      pred.next = target;
      pred.path_push = 1'b1;
      pred.path_bits = 2'(start + pc_t'(pos));
    end else begin
      pred.len  = desc_len;
      pred.next = start + pc_t'(desc_len);
    end
    return pred;
  endfunction

  // Loop result of a confident entry that continues on taken
  function automatic ol_loop_rsp_t loop_entry(loop_count_t iter, loop_count_t trip);
    ol_loop_rsp_t rsp;
    rsp = '0;
    rsp.hit = 1'b1;
    rsp.idx = Entry;
    rsp.slot = 1'b0;
    rsp.confident = 1'b1;
    rsp.dir = iter != trip;
    rsp.iter = iter;
    rsp.trip = trip;
    return rsp;
  endfunction

  // Present one block at S3 for a cycle and check the lock request and the capture mark
  task automatic at_s3(ol_pred_t pred, blk_len_t desc_len, logic used, ol_loop_rsp_t rsp,
                       logic lock, logic capture, lpbuf_blk_t index, string what);
    s3_valid = 1'b1;
    s3_pred = pred;
    s3_desc_len = desc_len;
    s3_loop_used = used;
    s3_loop = rsp;
    #1;
    check(s3_lock == lock, $sformatf("%s: lock %0d, expected %0d", what, s3_lock, lock));
    check(s3_mark.capture == capture, $sformatf(
          "%s: capture mark %0d, expected %0d", what, s3_mark.capture, capture));
    if (capture) begin
      check(s3_mark.index == index, $sformatf(
            "%s: capture index %0d, expected %0d", what, s3_mark.index, index));
    end
    @(posedge clk);
    #1;
    s3_valid = 1'b0;
  endtask

  // Fire S1 once and check whether it replays and what
  task automatic at_s1(logic replay, lpbuf_blk_t index, ol_pred_t pred, string what);
    s1_fire = 1'b1;
    #1;
    check(s1_replay == replay, $sformatf("%s: replay %0d, expected %0d", what, s1_replay, replay));
    if (replay) begin
      check(s1_index == index, $sformatf("%s: index %0d, expected %0d", what, s1_index, index));
      check(s1_pred == pred, $sformatf("%s: replayed prediction differs", what));
    end
    @(posedge clk);
    #1;
    s1_fire = 1'b0;
  endtask

  task automatic front_flush(ftq_id_t id);
    other_flush = '0;
    other_flush.valid = 1'b1;
    other_flush.src = SRC_BACKEND;
    other_flush.id = id;
    @(posedge clk);
    #1;
    other_flush = '0;
  endtask

  // Retire one block in a cycle with nothing at S3
  task automatic retire(ftq_id_t id);
    retire_valid = 1'b1;
    retire_id = id;
    @(posedge clk);
    #1;
    retire_valid = 1'b0;
  endtask

  // Run the two-block loop twice while it must not arm
  task automatic loop_unarmed(loop_count_t iter, string what);
    for (int round = 0; round < 2; round++) begin
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": A"});
      at_s3(block_b, DescLenB, 1'b1, loop_entry(iter + loop_count_t'(round), loop_count_t'(60)),
            1'b0, 1'b0, '0, {what, ": B does not arm"});
    end
  endtask

  // Write a CSR and wait until the control unit runs again
  task automatic csr_write(logic [11:0] addr, logic [63:0] data);
    csr_valid = 1'b1;
    csr_req   = '{write: 1'b1, addr: addr, wdata: data};
    do @(posedge clk); while (!csr_ready);
    #1;
    csr_valid = 1'b0;
    while (ctl_hold) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Two-block loop: A at the top, B closing back to the top
  localparam blk_len_t LenA = blk_len_t'(16);
  localparam parcel_t PosB = parcel_t'(10);
  localparam blk_len_t DescLenB = blk_len_t'(16);

  ol_pred_t block_a;
  ol_pred_t block_b;
  ol_pred_t replay_a;
  ol_pred_t replay_b;
  ol_loop_rsp_t reversed_exit;

  initial begin
    block_a  = straight(Top, LenA);
    block_b  = conditional(Top + pc_t'(LenA), PosB, Top, 1'b1, DescLenB);
    replay_a = block_a;
    replay_b = block_b;
  end

  // Capture and lock on the two-block loop far from its trip count, and replay its first block
  task automatic lock_and_keep(string what);
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": first A"});
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(1), loop_count_t'(60)), 1'b0, 1'b0, '0,
          {what, ": arming B"});
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b1, lpbuf_blk_t'(0), {what, ": captured A"});
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(2), loop_count_t'(60)), 1'b1, 1'b1,
          lpbuf_blk_t'(1), {what, ": locking B"});
    at_s1(1'b1, lpbuf_blk_t'(0), replay_a, {what, ": replayed A"});
  endtask

  // End the lock by a CTRL write in the S2 cycle of a replayed closing block
  // The replayed closing block and the replayed block behind it reach S3 after the lock ended and
  // must neither arm nor be captured. With loop_on the loop predictor still gives the closing
  // branch to the blocks fired after the lock ended, which arm and lock again.
  task automatic end_lock_at_replay(logic [63:0] ctrl, logic loop_on, string what);
    lock_and_keep(what);
    at_s1(1'b1, lpbuf_blk_t'(1), replay_b, {what, ": replayed B fires"});

    // Accept the write while replayed A is at S3 and replayed B at S2
    s3_replay = 1'b1;
    fork
      csr_write(AddrCtrl, ctrl);
      at_s1(1'b1, lpbuf_blk_t'(0), replay_a, {what, ": replayed A fires in the write cycle"});
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": replayed A at S3"});
    join

    // Present the replayed blocks at S3 while S1 predicts from the arrays
    fork
      at_s1(1'b0, '0, '0, {what, ": B fires from the arrays"});
      at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(3), loop_count_t'(60)), 1'b0, 1'b0,
            '0, {what, ": replayed B does not arm"});
    join
    fork
      at_s1(1'b0, '0, '0, {what, ": A fires from the arrays"});
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": replayed A is not captured"});
    join
    s3_replay = 1'b0;

    // Run the blocks fired after the lock ended
    if (loop_on) begin
      at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(4), loop_count_t'(60)), 1'b0, 1'b0,
            '0, {what, ": B from the arrays arms"});
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b1, lpbuf_blk_t'(0), {what, ": A is captured"});
      at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(5), loop_count_t'(60)), 1'b1, 1'b1,
            lpbuf_blk_t'(1), {what, ": B locks again"});
      at_s1(1'b1, lpbuf_blk_t'(0), replay_a, {what, ": replayed A of the new lock"});
    end else begin
      at_s3(block_b, DescLenB, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": B with no loop entry"});
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": A is not captured"});
      at_s3(block_b, DescLenB, 1'b0, '0, 1'b0, 1'b0, '0, {what, ": B ends the run"});
    end
    csr_write(AddrCtrl, 64'h3ff);
  endtask

  // Capture and lock on the two-block loop, then replay to the trip count
  task automatic lock_and_replay(loop_count_t iter, loop_count_t trip);
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "first A");
    at_s3(block_b, DescLenB, 1'b1, loop_entry(iter - 2, trip), 1'b0, 1'b0, '0, "arming B");
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b1, lpbuf_blk_t'(0), "captured A");
    at_s3(block_b, DescLenB, 1'b1, loop_entry(iter - 1, trip), 1'b1, 1'b1, lpbuf_blk_t'(1),
          "locking B");

    // The count after the locking block is iter, and B replays until it reaches the trip count
    for (loop_count_t count = iter; count < trip; count++) begin
      at_s1(1'b1, lpbuf_blk_t'(0), replay_a, $sformatf("replayed A at count %0d", count));
      at_s1(1'b1, lpbuf_blk_t'(1), replay_b, $sformatf("replayed B at count %0d", count));
    end
    at_s1(1'b1, lpbuf_blk_t'(0), replay_a, "last replayed A");
    at_s1(1'b0, '0, '0, "exit B from the arrays");
    at_s1(1'b0, '0, '0, "after the exit");
  endtask

  // Run a loop of full straight blocks closed by a 32-bit branch at pos, twice
  // The first round arms the sequencer and the second captures the body and locks when it fits.
  task automatic lock_long_body(int unsigned blocks, parcel_t pos, logic fits, string what);
    ol_pred_t closing;
    closing = conditional(Top + pc_t'(16 * blocks), pos, Top, 1'b1, DescLenB);
    for (int round = 0; round < 2; round++) begin
      for (int b = 0; b < int'(blocks); b++) begin
        at_s3(straight(Top + pc_t'(16 * b), LenA), LenA, 1'b0, '0, 1'b0, fits && round == 1,
              lpbuf_blk_t'(b), $sformatf("%s: block %0d of round %0d", what, b, round));
      end
      at_s3(
          closing, closing.len, 1'b1, loop_entry(loop_count_t'(round + 1), loop_count_t'(60)),
          fits && round == 1, fits && round == 1, lpbuf_blk_t'(blocks), $sformatf(
          "%s: closing after %0d parcels in round %0d", what, 16 * blocks + int'(closing.len), round
          ));
    end
  endtask

  initial begin
    enable = 1'b1;
    clear = 1'b0;
    csr_valid = 1'b0;
    csr_req = '0;
    other_flush = '0;
    retire_valid = 1'b0;
    retire_id = '0;
    s1_fire = 1'b0;
    s2_index = '0;
    s3_valid = 1'b0;
    s3_replay = 1'b0;
    s3_pred = '0;
    s3_desc_len = '0;
    s3_loop_used = 1'b0;
    s3_loop = '0;
    reset_dut();

    $display("tb_pred_lpbuf: lock on a two-block loop and replay to the trip count");
    lock_and_replay(loop_count_t'(3), loop_count_t'(6));
    s2_index = lpbuf_blk_t'(1);
    #1;
    check(s2_desc.len == DescLenB && s2_desc.slot == block_b.slot,
          "recorded description of the closing block");

    $display("tb_pred_lpbuf: lock with one iteration left replays no closing block");
    reset_dut();
    lock_and_replay(loop_count_t'(5), loop_count_t'(5));

    $display("tb_pred_lpbuf: a not-taken conditional in the body keeps the loop ineligible");
    reset_dut();
    for (int round = 0; round < 3; round++) begin
      at_s3(conditional(Top, parcel_t'(4), Top + pc_t'(40), 1'b0, LenA), LenA, 1'b0, '0, 1'b0, 1'b0,
            '0, "A with a not-taken branch");
      at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(round + 1), loop_count_t'(9)), 1'b0,
            1'b0, '0, "B after a dirty run");
    end

    $display("tb_pred_lpbuf: a body of 33 32-bit instructions in five blocks locks");
    reset_dut();
    lock_long_body(4, parcel_t'(0), 1'b1, "66-parcel body");
    at_s1(1'b1, lpbuf_blk_t'(0), straight(Top, LenA), "replayed first block of the 66-parcel body");

    $display("tb_pred_lpbuf: a body of %0d parcels in eight blocks locks", BodyParcels);
    reset_dut();
    lock_long_body(7, parcel_t'(14), 1'b1, "full body");
    at_s1(1'b1, lpbuf_blk_t'(0), straight(Top, LenA), "replayed first block of the full body");

    $display("tb_pred_lpbuf: a body one parcel over %0d is ineligible", BodyParcels);
    reset_dut();
    lock_long_body(7, parcel_t'(15), 1'b0, "body over the storage");

    $display("tb_pred_lpbuf: a ninth block ends the capture");
    reset_dut();
    for (int round = 0; round < 2; round++) begin
      for (int b = 0; b < 8; b++) begin
        at_s3(straight(Top + pc_t'(6 * b), blk_len_t'(6)), blk_len_t'(6), 1'b0, '0, 1'b0, 1'b0, '0,
              "nine-block body");
      end
      at_s3(conditional(Top + pc_t'(48), parcel_t'(2), Top, 1'b1, DescLenB), DescLenB, 1'b1,
            loop_entry(loop_count_t'(round + 1), loop_count_t'(9)), 1'b0, 1'b0, '0,
            "closing ninth block");
    end

    $display("tb_pred_lpbuf: a back-end flush during capture returns to idle");
    reset_dut();
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "first A");
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(1), loop_count_t'(9)), 1'b0, 1'b0, '0,
          "arming B");
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b1, lpbuf_blk_t'(0), "captured A");
    front_flush(ftq_id_t'(2));
    retire(ftq_id_t'(2));
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "A after the flush");
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(1), loop_count_t'(9)), 1'b0, 1'b0, '0,
          "B arms again");
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b1, lpbuf_blk_t'(0), "captured A");
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(2), loop_count_t'(9)), 1'b1, 1'b1,
          lpbuf_blk_t'(1), "locking B");

    $display("tb_pred_lpbuf: an S3 override of a replayed block ends the lock");
    at_s1(1'b1, lpbuf_blk_t'(0), replay_a, "replayed A");
    other_flush = '0;
    other_flush.valid = 1'b1;
    other_flush.src = SRC_S3;
    @(posedge clk);
    #1;
    other_flush = '0;
    at_s1(1'b0, '0, '0, "after the override");

    $display("tb_pred_lpbuf: a back-end redirect holds off the lock until its block retires");
    reset_dut();
    front_flush(ftq_id_t'(5));
    loop_unarmed(loop_count_t'(1), "redirect pending");
    retire(ftq_id_t'(4));
    loop_unarmed(loop_count_t'(3), "older block retired");
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "A before the retire");
    retire_valid = 1'b1;
    retire_id = ftq_id_t'(5);
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(5), loop_count_t'(60)), 1'b0, 1'b0, '0,
          "B in the retire cycle");
    retire_valid = 1'b0;
    lock_and_keep("after the retire");

    $display("tb_pred_lpbuf: a later back-end redirect replaces the named block");
    reset_dut();
    front_flush(ftq_id_t'(5));
    front_flush(ftq_id_t'(39));
    retire(ftq_id_t'(5));
    loop_unarmed(loop_count_t'(1), "first block retired");
    retire(ftq_id_t'(7));
    loop_unarmed(loop_count_t'(3), "block with the same index retired");
    retire(ftq_id_t'(39));
    lock_and_keep("after the second block retired");

    $display("tb_pred_lpbuf: a reset clears a pending redirect");
    reset_dut();
    front_flush(ftq_id_t'(9));
    reset_dut();
    lock_and_keep("after the reset");

    $display("tb_pred_lpbuf: a clear CTRL.LPBUF never arms");
    reset_dut();
    enable = 1'b0;
    for (int round = 0; round < 3; round++) begin
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "A while disabled");
      at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(round + 1), loop_count_t'(9)), 1'b0,
            1'b0, '0, "B while disabled");
    end
    enable = 1'b1;

    $display("tb_pred_lpbuf: an entry on its exit iteration is not a closing branch");
    reset_dut();
    reversed_exit = loop_entry(loop_count_t'(4), loop_count_t'(4));
    reversed_exit.dir = 1'b1;
    for (int round = 0; round < 3; round++) begin
      at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "A");
      at_s3(block_b, DescLenB, 1'b1, reversed_exit, 1'b0, 1'b0, '0,
            "B taken on the exit of a not-taken entry");
    end

    $display("tb_pred_lpbuf: a flush command of another structure ends the lock");
    reset_dut();
    while (!ctl_ready) begin
      @(posedge clk);
      #1;
    end
    lock_and_keep("before the BTB flush");
    csr_write(AddrFlush, 64'h2);
    at_s1(1'b0, '0, '0, "after the BTB flush");

    $display("tb_pred_lpbuf: a CTRL write that clears no enable keeps the lock");
    lock_and_keep("before the CTRL rewrite");
    csr_write(AddrCtrl, 64'h3ff);
    at_s1(1'b1, lpbuf_blk_t'(1), replay_b, "replayed B after the CTRL rewrite");
    csr_write(AddrCtrl, 64'h0ff);
    at_s1(1'b1, lpbuf_blk_t'(0), replay_a, "replayed A after FILTER and WAYPRED cleared");
    csr_write(AddrCtrl, 64'h3ff);
    at_s1(1'b1, lpbuf_blk_t'(1), replay_b, "replayed B after FILTER and WAYPRED set");

    $display("tb_pred_lpbuf: a CTRL write that clears the TAGE bit ends the lock");
    csr_write(AddrCtrl, 64'h3fb);
    at_s1(1'b0, '0, '0, "after CTRL.TAGE cleared");
    csr_write(AddrCtrl, 64'h3ff);

    $display("tb_pred_lpbuf: a CTRL write accepted in the lock cycle ends the new lock");
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b0, '0, "first A");
    at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(1), loop_count_t'(60)), 1'b0, 1'b0, '0,
          "arming B");
    at_s3(block_a, LenA, 1'b0, '0, 1'b0, 1'b1, lpbuf_blk_t'(0), "captured A");
    fork
      csr_write(AddrCtrl, 64'h3fe);
      at_s3(block_b, DescLenB, 1'b1, loop_entry(loop_count_t'(2), loop_count_t'(60)), 1'b1, 1'b1,
            lpbuf_blk_t'(1), "B locks in the write cycle");
    join
    at_s1(1'b0, '0, '0, "after the write in the lock cycle");
    csr_write(AddrCtrl, 64'h3ff);

    $display("tb_pred_lpbuf: a replayed closing block at S3 after CTRL.LOOP cleared does not arm");
    end_lock_at_replay(64'h3ef, 1'b0, "CTRL.LOOP cleared");

    $display("tb_pred_lpbuf: after CTRL.TAGE cleared only the blocks fired later arm");
    end_lock_at_replay(64'h3fb, 1'b1, "CTRL.TAGE cleared");

    if (errors == 0) begin
      $display("PASS tb_pred_lpbuf: %0d checks", checks);
    end else begin
      $display("FAIL tb_pred_lpbuf: %0d of %0d checks failed", errors, checks);
      $fatal(1, "loop buffer sequencer test failed");
    end
    $finish;
  end

endmodule
