// Loop storage testbench

module tb_lpbuf_store;
  import ol_pkg::*;

  typedef logic [BlockParcels-1:0][15:0] parcels_t;
  typedef logic [BlockParcels:0][15:0] load_t;

  localparam blk_len_t Len = blk_len_t'(8);
  localparam blk_len_t FullLen = blk_len_t'(BlockParcels);
  localparam int unsigned BodyBlocks = OL_CFG.lpbuf_blocks;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // Stimulus
  logic cap_valid;
  lpbuf_blk_t cap_index;
  blk_len_t cap_len;
  parcels_t cap_parcels;
  lpbuf_blk_t rep_index;
  blk_len_t rep_len;
  lpbuf_blk_t rep_load_idx;

  // Responses
  logic rep_served;
  load_t rep_load_data;

  ol_lpbuf u_dut (
      .clk_i          (clk),
      .store_clk_en_i (1'b1),
      .rst_ni         (rst_n),
      .enable_i       (1'b1),
      .clear_i        (1'b0),
      .cap_valid_i    (cap_valid),
      .cap_index_i    (cap_index),
      .cap_len_i      (cap_len),
      .cap_ok_i       (1'b1),
      .cap_parcels_i  (cap_parcels),
      .rep_index_i    (rep_index),
      .rep_len_i      (rep_len),
      .rep_served_o   (rep_served),
      .rep_load_idx_i (rep_load_idx),
      .rep_load_data_o(rep_load_data)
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

  // Make distinct parcels for one block
  function automatic parcels_t block_parcels(int unsigned seed);
    parcels_t parcels;
    for (int unsigned k = 0; k < BlockParcels; k++) begin
      parcels[k] = 16'(seed * 256 + k);
    end
    return parcels;
  endfunction

  // Compare the loaded parcels of the block length
  function automatic void check_load(parcels_t expected, string what, blk_len_t len = Len);
    logic same;
    same = 1'b1;
    for (int unsigned k = 0; k < int'(len); k++) begin
      same &= rep_load_data[k] == expected[k];
    end
    check(same, what);
  endfunction

  // Compare the parcel after the block length, the second half of a straddling instruction
  function automatic void check_upper(logic [15:0] expected, string what, blk_len_t len = Len);
    check(rep_load_data[len] == expected, $sformatf(
          "%s: got %h, expected %h", what, rep_load_data[len], expected));
  endfunction

  // Capture a body of full blocks, the last one of last_len parcels
  task automatic capture_body(int unsigned seed, blk_len_t last_len);
    for (int unsigned b = 0; b < BodyBlocks; b++) begin
      cap_valid = 1'b1;
      cap_index = lpbuf_blk_t'(b);
      cap_len = b == BodyBlocks - 1 ? last_len : FullLen;
      cap_parcels = block_parcels(seed + b);
      @(posedge clk);
      #1;
    end
    cap_valid = 1'b0;
    cap_len   = Len;
  endtask

  // Check that every block of the body is served and loads its own parcels
  task automatic check_body(int unsigned seed, blk_len_t last_len, logic kept, string what);
    for (int unsigned b = 0; b < BodyBlocks; b++) begin
      rep_index = lpbuf_blk_t'(b);
      rep_len = b == BodyBlocks - 1 ? last_len : FullLen;
      rep_load_idx = lpbuf_blk_t'(b);
      #1;
      check(rep_served == kept, $sformatf(
            "%s: block %0d served %0d, expected %0d", what, b, rep_served, kept));
      if (kept) begin
        check_load(block_parcels(seed + b), $sformatf("%s: block %0d loads its parcels", what, b),
                   rep_len);
      end
      if (kept && b < BodyBlocks - 1) begin
        check_upper(block_parcels(seed + b + 1) [0], $sformatf(
                    "%s: block %0d loads parcel 0 of the next block", what, b), rep_len);
      end
    end
    rep_index = '0;
    rep_len   = Len;
  endtask

  initial begin
    rst_n = 1'b0;
    cap_valid = 1'b0;
    cap_index = '0;
    cap_len = Len;
    cap_parcels = '0;
    rep_index = '0;
    rep_len = Len;
    rep_load_idx = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    // Load the first block of a two-block loop while its second block is captured
    $display("store: two-block loop, first replay loaded beside the last capture");
    #1;
    cap_valid   = 1'b1;
    cap_index   = lpbuf_blk_t'(0);
    cap_parcels = block_parcels(1);
    @(posedge clk);
    #1;
    cap_index = lpbuf_blk_t'(1);
    cap_parcels = block_parcels(2);
    rep_load_idx = lpbuf_blk_t'(0);
    #1;
    check_load(block_parcels(1),
               "block 0 loads its own captured parcels during the capture of block 1");
    check_upper(block_parcels(2) [0], "block 0 loads parcel 0 of block 1 during its capture");
    @(posedge clk);
    #1;
    cap_valid = 1'b0;
    rep_load_idx = lpbuf_blk_t'(1);
    #1;
    check_load(block_parcels(2), "block 1 loads its captured parcels");
    rep_load_idx = lpbuf_blk_t'(0);
    #1;
    check_upper(block_parcels(2) [0], "block 0 loads parcel 0 of block 1 from the storage");

    // Load a one-block loop in the cycle its block is captured
    $display("store: one-block loop, first replay loaded beside its capture");
    cap_valid = 1'b1;
    cap_index = lpbuf_blk_t'(0);
    cap_parcels = block_parcels(3);
    rep_load_idx = lpbuf_blk_t'(0);
    #1;
    check_load(block_parcels(3), "block 0 loads the parcels captured in the same cycle");
    @(posedge clk);
    #1;
    cap_valid = 1'b0;
    #1;
    check_load(block_parcels(3), "block 0 loads its stored parcels after the capture");

    // Fill the storage, overflow it by one parcel, and fill it again
    $display("store: eight blocks of %0d parcels fill the body and are served", BlockParcels);
    capture_body(16, FullLen);
    check_body(16, FullLen, 1'b1, "full body");

    $display("store: a body one parcel over the storage is not kept");
    capture_body(32, FullLen + blk_len_t'(1));
    check_body(32, FullLen + blk_len_t'(1), 1'b0, "body over the storage");

    $display("store: a full body captured after the overflow is kept again");
    capture_body(48, FullLen);
    check_body(48, FullLen, 1'b1, "full body after the overflow");

    if (errors == 0) begin
      $display("PASS tb_lpbuf_store: %0d checks", checks);
    end else begin
      $display("FAIL tb_lpbuf_store: %0d of %0d checks failed", errors, checks);
      $fatal(1, "loop storage test failed");
    end
    $finish;
  end

endmodule
