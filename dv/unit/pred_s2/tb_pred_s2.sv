// Prediction stage S2 testbench

module tb_pred_s2;
  import ol_pkg::*;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Stage ports
  ol_enable_t enable;
  logic flush_valid;
  logic s1_load;
  ol_s2_stage_t s1_block;
  ol_btb_rsp_t btb_rsp;
  logic btb_way_hold;
  ol_dir_rsp_t dir_rsp;
  lpbuf_blk_t replay_index;
  blk_desc_t replay_desc;
  logic btb_wr_valid;
  btb_set_t btb_wr_set;
  logic btb_region_write;
  logic touch_valid;
  btb_set_t touch_set;
  btb_way_t touch_way;
  logic loop_rd_valid;
  pc_t loop_rd_pc;
  logic sc_rd_valid;
  logic sc_rd_filtered;
  pc_t sc_rd_pc;
  logic itt_rd_valid;
  logic itt_rd_filtered;
  pc_t itt_rd_pc;
  ol_ckpt_t itt_rd_ckpt;
  ctx_id_t itt_rd_ctx;
  logic s2_valid;
  ftq_id_t s2_id;
  logic way_hold;
  logic s3_valid;
  ol_s3_stage_t s3;
  logic s3_fall_same;
  logic [1:0] s3_target_same;

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;

  ol_pred_s2 u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .flush_valid_i     (flush_valid),
      .s1_load_i         (s1_load),
      .s1_block_i        (s1_block),
      .btb_rsp_i         (btb_rsp),
      .btb_way_hold_i    (btb_way_hold),
      .dir_rsp_i         (dir_rsp),
      .replay_index_o    (replay_index),
      .replay_desc_i     (replay_desc),
      .btb_wr_valid_i    (btb_wr_valid),
      .btb_wr_set_i      (btb_wr_set),
      .btb_region_write_i(btb_region_write),
      .btb_touch_valid_o (touch_valid),
      .btb_touch_set_o   (touch_set),
      .btb_touch_way_o   (touch_way),
      .loop_rd_valid_o   (loop_rd_valid),
      .loop_rd_pc_o      (loop_rd_pc),
      .sc_rd_valid_o     (sc_rd_valid),
      .sc_rd_filtered_o  (sc_rd_filtered),
      .sc_rd_pc_o        (sc_rd_pc),
      .itt_rd_valid_o    (itt_rd_valid),
      .itt_rd_filtered_o (itt_rd_filtered),
      .itt_rd_pc_o       (itt_rd_pc),
      .itt_rd_ckpt_o     (itt_rd_ckpt),
      .itt_rd_ctx_o      (itt_rd_ctx),
      .valid_o           (s2_valid),
      .id_o              (s2_id),
      .ras_o             (),
      .way_hold_o        (way_hold),
      .s3_valid_o        (s3_valid),
      .s3_o              (s3),
      .s3_fall_same_o    (s3_fall_same),
      .s3_target_same_o  (s3_target_same)
  );

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // Check the registered next-address compares of every block in S3
  always @(negedge clk) begin
    if (rst_n && s3_valid) begin
      check(s3_fall_same == (s3.start + pc_t'(s3.desc.len) == s3.s1.next),
            "fall-through compare with the S1 next address");
      for (int s = 0; s < 2; s++) begin
        check(s3_target_same[s] == (s3.desc.slot[s].target == s3.s1.next),
              "slot target compare with the S1 next address");
      end
    end
  end

  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Block start with a chosen BTB set
  function automatic pc_t start_of(btb_set_t set);
    pc_t pc;
    pc = '0;
    pc[9:1] = set;
    pc[30:19] = 12'h5A5;
    return pc;
  endfunction

  // Description with one slot of the given kind at parcel 6
  function automatic blk_desc_t desc_with(br_kind_t kind);
    blk_desc_t desc;
    desc = '0;
    desc.len = blk_len_t'(BlockParcels);
    desc.slot[0].valid = 1'b1;
    desc.slot[0].pos = parcel_t'(6);
    desc.slot[0].kind = kind;
    desc.slot[0].target = pc_t'(38'h1234);
    return desc;
  endfunction

  // Direction result with low confidence on slot 0 and a recognisable tag field
  function automatic ol_dir_rsp_t dir_with(logic [1:0] dir, tage_tag_t tag);
    ol_dir_rsp_t rsp;
    rsp = '0;
    rsp.dir = dir;
    rsp.pick[0].low_conf = 1'b1;
    rsp.meta.tag[0] = tag;
    return rsp;
  endfunction

  task automatic idle_inputs();
    enable = '1;
    flush_valid = 1'b0;
    s1_load = 1'b0;
    s1_block = '0;
    btb_rsp = '0;
    btb_way_hold = 1'b0;
    dir_rsp = '0;
    replay_desc = '0;
    btb_wr_valid = 1'b0;
    btb_wr_set = '0;
    btb_region_write = 1'b0;
  endtask

  // Offer a block at S1 for one cycle, marking its reads as ol_pred does
  task automatic fire(input ftq_id_t id, input pc_t start, input logic filtered,
                      input blk_desc_t copy);
    logic copy_cond;
    copy_cond = copy.slot[0].valid && copy.slot[0].kind == BR_COND;
    s1_load = 1'b1;
    s1_block = '0;
    s1_block.id = id;
    s1_block.start = start;
    s1_block.ubtb_hit = filtered;
    s1_block.btb_read = !filtered;
    s1_block.dir_read = !filtered || copy_cond;
    s1_block.dir_filtered = filtered && !copy_cond;
    s1_block.filtered = filtered;
    s1_block.ubtb_set = btb_set_of(start);
    s1_block.ubtb_way = btb_way_t'(2);
    s1_block.ubtb_desc = copy;
    step();
    s1_load = 1'b0;
  endtask

  // Present a BTB hit with a description
  task automatic btb_hit(input pc_t start, input blk_desc_t desc);
    btb_rsp = '0;
    btb_rsp.hit = 1'b1;
    btb_rsp.set = btb_set_of(start);
    btb_rsp.way = btb_way_t'(1);
    btb_rsp.desc = desc;
  endtask

  // A block without a way miss
  task automatic plain_block();
    pc_t start;
    $display("plain: BTB hit with a low-confidence conditional slot");
    start = start_of(9'd17);
    fire(ftq_id_t'(1), start, 1'b0, '0);
    btb_hit(start, desc_with(BR_COND));
    dir_rsp = dir_with(2'b01, tage_tag_t'(12'h0AB));
    #1;
    check(s2_valid && s2_id == ftq_id_t'(1), "block in S2");
    check(!way_hold && !touch_valid, "no hold and no touch");
    check(loop_rd_valid && loop_rd_pc == start, "loop search for a conditional slot");
    check(sc_rd_valid && !sc_rd_filtered, "corrector read for a low-confidence conditional slot");
    check(itt_rd_valid && itt_rd_filtered, "indirect read filtered without an indirect slot");
    step();
    btb_rsp = '0;
    dir_rsp = '0;
    #1;
    check(s3_valid && !s2_valid, "block moved to S3");
    check(s3.btb_hit && s3.btb_way == btb_way_t'(1) && s3.desc == desc_with(BR_COND),
          "S3 takes the BTB description");
    check(s3.tage_dir == 2'b01 && s3.tage.tag[0] == tage_tag_t'(12'h0AB), "S3 takes the direction");
    check(s3.loop_read && s3.sc_read && !s3.itt_read, "S3 records the reads made");
    check(!s3.btb_written, "no BTB write seen");
    step();
    check(!s3_valid, "pipeline empty");
  endtask

  // A way miss keeps the block a second cycle
  task automatic way_miss();
    pc_t start;
    $display("way miss: the block stays in S2 and launches in its second cycle");
    start = start_of(9'd40);
    fire(ftq_id_t'(2), start, 1'b0, '0);
    btb_way_hold = 1'b1;
    dir_rsp = dir_with(2'b01, tage_tag_t'(12'h111));
    #1;
    check(way_hold, "hold reported");
    check(!loop_rd_valid && !sc_rd_valid && !itt_rd_valid, "no launch in the first cycle");
    step();
    btb_way_hold = 1'b0;
    dir_rsp = dir_with(2'b00, tage_tag_t'(12'h222));
    dir_rsp.pick[0].low_conf = 1'b0;
    btb_hit(start, desc_with(BR_COND));
    #1;
    check(s2_valid && s2_id == ftq_id_t'(2), "block still in S2");
    check(!s3_valid, "no block entered S3");
    check(!way_hold, "hold reported once");
    check(loop_rd_valid, "loop search in the second cycle");
    check(sc_rd_valid && !sc_rd_filtered, "corrector launch uses the first cycle's direction");
    step();
    btb_rsp = '0;
    dir_rsp = '0;
    #1;
    check(s3_valid && s3.id == ftq_id_t'(2), "block in S3 after two S2 cycles");
    check(s3.tage.tag[0] == tage_tag_t'(12'h111) && s3.tage_dir == 2'b01,
          "S3 keeps the direction read at S1");
    check(s3.btb_hit && s3.desc == desc_with(BR_COND), "S3 takes the second-cycle BTB result");
    step();
  endtask

  // A flush in the first cycle of a way miss ends it
  task automatic way_miss_flushed();
    $display("way miss: a flush in the first cycle removes the block");
    fire(ftq_id_t'(3), start_of(9'd41), 1'b0, '0);
    btb_way_hold = 1'b1;
    flush_valid  = 1'b1;
    #1;
    check(!way_hold, "hold not reported for a removed block");
    step();
    btb_way_hold = 1'b0;
    flush_valid  = 1'b0;
    #1;
    check(!s2_valid && !s3_valid, "block gone");
    check(!loop_rd_valid && !sc_rd_valid && !itt_rd_valid, "no launch for the removed block");
    step();
    check(!s3_valid, "nothing reaches S3");
  endtask

  // A filtered block takes the micro-BTB copy in both CTRL.FILTER settings
  task automatic filtered_block();
    pc_t start;
    start = start_of(9'd77);
    for (int setting = 1; setting >= 0; setting--) begin
      $display("filtered: the micro-BTB copy stands in for the BTB read, FILTER %0d", setting);
      enable.filter = 1'(setting);
      fire(ftq_id_t'(4 + setting), start, 1'b1, desc_with(BR_JAL));
      btb_hit(start, desc_with(BR_CALL));
      dir_rsp = dir_with(2'b01, tage_tag_t'(12'h0CD));
      #1;
      check(touch_valid && touch_set == btb_set_of(start) && touch_way == btb_way_t'(2),
            "copied way touched");
      check(loop_rd_valid == (setting == 0), "loop search only without the filter");
      check(itt_rd_valid && itt_rd_filtered, "indirect read claimed and filtered");
      check(sc_rd_valid && sc_rd_filtered, "corrector read claimed and filtered");
      step();
      btb_rsp = '0;
      dir_rsp = '0;
      #1;
      check(s3_valid && s3.btb_hit && s3.btb_set == btb_set_of(start
            ) && s3.btb_way == btb_way_t'(2), "S3 hit, set and way from the copy");
      check(s3.desc == desc_with(BR_JAL), "S3 description from the copy");
      check(
          !s3.dir_read && s3.tage == '0 && s3.tage_dir == 2'b00 && s3.low_conf == 2'b00 &&
            s3.bim_pred == 2'b00 && s3.bim_hyst == 2'b00,
          "S3 records no direction read");
      check(!s3.loop_read && !s3.sc_read && !s3.itt_read, "S3 records no S2 read");
      step();
    end
    enable.filter = 1'b1;
  endtask

  // Reads whose result a block cannot use are filtered in both settings
  task automatic filtered_reads();
    pc_t start;
    start = start_of(9'd99);
    for (int setting = 1; setting >= 0; setting--) begin
      enable.filter = 1'(setting);

      $display("filtered reads: a confident conditional slot, FILTER %0d", setting);
      fire(ftq_id_t'(10), start, 1'b0, '0);
      btb_hit(start, desc_with(BR_COND));
      dir_rsp = dir_with(2'b01, tage_tag_t'(12'h0EF));
      dir_rsp.pick[0].low_conf = 1'b0;
      #1;
      check(loop_rd_valid, "loop search for a conditional slot");
      check(sc_rd_valid && sc_rd_filtered, "corrector read filtered without low confidence");
      check(itt_rd_valid && itt_rd_filtered, "indirect read filtered without an indirect slot");
      step();
      btb_rsp = '0;
      dir_rsp = '0;
      #1;
      check(s3_valid && s3.dir_read && s3.loop_read && !s3.sc_read && !s3.itt_read,
            "S3 records the direction and loop reads only");
      step();

      $display("filtered reads: an indirect slot, FILTER %0d", setting);
      fire(ftq_id_t'(11), start, 1'b0, '0);
      btb_hit(start, desc_with(BR_IJMP));
      dir_rsp = dir_with(2'b00, tage_tag_t'(12'h0EF));
      #1;
      check(loop_rd_valid == (setting == 0), "loop search only without the filter");
      check(sc_rd_valid && sc_rd_filtered, "corrector read filtered without a conditional slot");
      check(itt_rd_valid && !itt_rd_filtered, "indirect read for an indirect slot");
      step();
      btb_rsp = '0;
      dir_rsp = '0;
      #1;
      check(s3_valid && !s3.loop_read && !s3.sc_read && s3.itt_read,
            "S3 records the indirect read only");
      step();

      $display("filtered reads: a micro-BTB copy with a conditional slot, FILTER %0d", setting);
      fire(ftq_id_t'(12), start, 1'b1, desc_with(BR_COND));
      dir_rsp = dir_with(2'b01, tage_tag_t'(12'h0EF));
      #1;
      check(sc_rd_valid && !sc_rd_filtered, "corrector read for a low-confidence copy");
      step();
      dir_rsp = '0;
      #1;
      check(s3_valid && s3.dir_read && s3.sc_read && s3.tage_dir == 2'b01,
            "S3 records the direction and corrector reads");
      step();
    end

    $display("filtered reads: no corrector claim while the direction tables are off");
    s1_load = 1'b1;
    s1_block = '0;
    s1_block.id = ftq_id_t'(13);
    s1_block.start = start;
    s1_block.btb_read = 1'b1;
    step();
    s1_load = 1'b0;
    btb_hit(start, desc_with(BR_COND));
    #1;
    check(!sc_rd_valid, "no corrector claim without a direction claim");
    btb_rsp = '0;
    step(2);
    enable.filter = 1'b1;
  endtask

  // BTB writes between S1 and S3 stop the fill
  task automatic written(input string name, input int unsigned when, input logic region,
                         input logic same_set, input logic hold, input logic expected);
    pc_t start;
    start = start_of(9'd90);
    s1_load = 1'b1;
    s1_block = '0;
    s1_block.id = ftq_id_t'(6);
    s1_block.start = start;
    s1_block.btb_read = 1'b1;
    for (int unsigned cycle = 0; cycle < (hold ? 4 : 3); cycle++) begin
      btb_wr_valid = cycle == when;
      btb_wr_set = same_set ? btb_set_of(start) : btb_set_of(start) + btb_set_t'(1);
      btb_region_write = region && cycle == when;
      btb_way_hold = hold && cycle == 1;
      step();
      s1_load = 1'b0;
    end
    btb_wr_valid = 1'b0;
    btb_region_write = 1'b0;
    #1;
    check(!s3_valid, $sformatf("%s: block left S3", name));
    step();
    check(!s2_valid && !s3_valid, $sformatf("%s: pipeline empty", name));
    check(u_dut.s3_q.btb_written == expected, $sformatf(
          "%s: fill %s", name, expected ? "blocked" : "allowed"));
  endtask

  task automatic fill_rule();
    $display("fill: writes from the S1 cycle to the cycle before S3");
    written("write to the set at S1", 0, 1'b0, 1'b1, 1'b0, 1'b1);
    written("write to the set at S2", 1, 1'b0, 1'b1, 1'b0, 1'b1);
    written("write to the set at S3", 2, 1'b0, 1'b1, 1'b0, 1'b0);
    written("write to another set at S2", 1, 1'b0, 1'b0, 1'b0, 1'b0);
    written("region write at S2", 1, 1'b1, 1'b0, 1'b0, 1'b1);
    written("write to the set in the second S2 cycle", 2, 1'b0, 1'b1, 1'b1, 1'b1);
    written("write to the set at S3 after a way miss", 3, 1'b0, 1'b1, 1'b1, 1'b0);
  endtask

  // A replayed block takes the recorded description and reads no table
  task automatic replayed_block();
    pc_t start;
    $display("replay: the recorded description stands in for every read");
    start = start_of(9'd120);
    s1_load = 1'b1;
    s1_block = '0;
    s1_block.id = ftq_id_t'(7);
    s1_block.start = start;
    s1_block.replay = 1'b1;
    s1_block.replay_index = lpbuf_blk_t'(3);
    step();
    s1_load = 1'b0;
    replay_desc = desc_with(BR_IJMP);
    btb_hit(start, desc_with(BR_JAL));
    dir_rsp = dir_with(2'b01, tage_tag_t'(12'h333));
    #1;
    check(replay_index == lpbuf_blk_t'(3), "recording index offered");
    check(!touch_valid, "no pseudo-LRU touch");
    check(!sc_rd_valid && !itt_rd_valid, "no corrector or indirect claim");
    step();
    btb_rsp = '0;
    dir_rsp = '0;
    replay_desc = '0;
    #1;
    check(s3_valid && s3.id == ftq_id_t'(7) && s3.replay, "replayed block in S3");
    check(s3.desc == desc_with(BR_IJMP), "S3 description from the recording");
    check(!s3.btb_hit && s3.btb_set == '0 && s3.btb_way == '0, "no BTB hit, set or way");
    check(s3.tage_dir == 2'b00 && !s3.dir_read && s3.tage == '0, "TAGE directions 0");
    check(!s3.sc_read && !s3.itt_read, "S3 records no corrector or indirect read");
    step();

    $display("replay: the loop search of a recorded conditional slot stays");
    s1_load = 1'b1;
    s1_block = '0;
    s1_block.id = ftq_id_t'(8);
    s1_block.start = start;
    s1_block.replay = 1'b1;
    step();
    s1_load = 1'b0;
    replay_desc = desc_with(BR_COND);
    #1;
    check(loop_rd_valid && loop_rd_pc == start, "loop search for the recorded conditional slot");
    check(!sc_rd_valid && !itt_rd_valid, "no corrector or indirect read");
    step();
    replay_desc = '0;
    step();
  endtask

  initial begin
    $display("tb_pred_s2: start");
    idle_inputs();
    step(3);
    rst_n = 1'b1;
    step();
    check(!s2_valid && !s3_valid, "empty after reset");
    plain_block();
    way_miss();
    way_miss_flushed();
    filtered_block();
    filtered_reads();
    fill_rule();
    replayed_block();
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "tb_pred_s2 failed");
    end
    $finish;
  end

endmodule
