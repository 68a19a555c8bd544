// Back-end port timing testbench

module tb_boundary;
  import ol_pkg::*;

  localparam int Redirects = 8;
  localparam int TimeoutCycles = 20000;

  // Clock, reset and ports
  logic clk;
  logic rst_ni;
  pc_t reset_pc;
  logic redir_valid;
  logic redir_ready;
  ol_redirect_t redir;
  logic [ResolvePorts-1:0] resolve_valid;
  logic resolve_ready;
  ol_resolve_t [ResolvePorts-1:0] resolve;
  logic [CommitWidth-1:0] commit_valid;
  logic commit_ready;
  ol_commit_t [CommitWidth-1:0] commit;
  logic fetch_req_valid;
  logic fetch_req_ready;
  ol_fetch_req_t fetch_req;
  logic fetch_kill;
  logic fetch_rsp_valid;
  logic fetch_rsp_ready;
  ol_fetch_rsp_t fetch_rsp;
  logic prefetch_valid;
  ol_prefetch_req_t prefetch;
  logic [DecodeWidth-1:0] dec_valid;
  ol_decode_t [DecodeWidth-1:0] dec;
  logic csr_req_ready;
  logic csr_rsp_valid;
  ol_csr_rsp_t csr_rsp;
  ol_trace_t trace;

  ol_bpu u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .reset_pc_i       (reset_pc),
      .redir_valid_i    (redir_valid),
      .redir_ready_o    (redir_ready),
      .redir_i          (redir),
      .resolve_valid_i  (resolve_valid),
      .resolve_ready_o  (resolve_ready),
      .resolve_i        (resolve),
      .commit_valid_i   (commit_valid),
      .commit_ready_o   (commit_ready),
      .commit_i         (commit),
      .fetch_req_valid_o(fetch_req_valid),
      .fetch_req_ready_i(fetch_req_ready),
      .fetch_req_o      (fetch_req),
      .fetch_kill_o     (fetch_kill),
      .fetch_rsp_valid_i(fetch_rsp_valid),
      .fetch_rsp_ready_o(fetch_rsp_ready),
      .fetch_rsp_i      (fetch_rsp),
      .prefetch_valid_o (prefetch_valid),
      .prefetch_ready_i (1'b1),
      .prefetch_o       (prefetch),
      .dec_valid_o      (dec_valid),
      .dec_ready_i      (1'b1),
      .dec_o            (dec),
      .csr_req_valid_i  (1'b0),
      .csr_req_ready_o  (csr_req_ready),
      .csr_req_i        ('0),
      .csr_rsp_valid_o  (csr_rsp_valid),
      .csr_rsp_ready_i  (1'b1),
      .csr_rsp_o        (csr_rsp),
      .trace_o          (trace)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Answer every request in the next cycle with c.nop parcels
  int pending;

  assign fetch_req_ready = 1'b1;
  assign fetch_rsp_valid = pending > 0;

  always_comb begin
    fetch_rsp = '0;
    for (int i = 0; i < BlockParcels; i++) begin
      fetch_rsp.parcels[i] = 16'h0001;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_ni || fetch_kill) begin
      pending <= 0;
    end else begin
      pending <= pending + int'(fetch_req_valid && fetch_req_ready) -
          int'(fetch_rsp_valid && fetch_rsp_ready);
    end
  end

  // Record the first instruction delivered after each redirect
  int cycle;
  logic seen;
  ftq_id_t seen_id;
  parcel_t seen_off;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (dec_valid[0] && !seen) begin
      seen <= 1'b1;
      seen_id <= dec[0].id;
      seen_off <= dec[0].off;
    end
  end

  // Record the instructions delivered of the first two blocks
  logic first_seen;
  ftq_id_t first_id;
  logic [1:0][BlockParcels-1:0] delivered;
  logic [1:0][BlockParcels-1:0] delivered_last;

  always @(posedge clk) begin
    if (!rst_ni) begin
      first_seen <= 1'b0;
      delivered <= '0;
      delivered_last <= '0;
    end else if (dec_valid[0]) begin
      ftq_id_t id;
      id = first_seen ? first_id : dec[0].id;
      first_seen <= 1'b1;
      first_id   <= id;
      for (int i = 0; i < DecodeWidth; i++) begin
        for (int b = 0; b < 2; b++) begin
          if (dec_valid[i] && dec[i].id == id + ftq_id_t'(b)) begin
            delivered[b][dec[i].off] <= 1'b1;
            delivered_last[b][dec[i].off] <= dec[i].last;
          end
        end
      end
    end
  end

  // Measure each redirect from its acceptance
  int  accepted_at;
  int  flush_at;
  int  s1_at;
  int  fetch_at;
  pc_t target;
  int  errors;

  always @(posedge clk) begin
    if (redir_valid && redir_ready) begin
      accepted_at = cycle;
      flush_at = -1;
      s1_at = -1;
      fetch_at = -1;
    end
    if (accepted_at >= 0) begin
      if (trace.flush.valid && flush_at < 0) begin
        flush_at = cycle - 1;
        if (trace.flush.src != SRC_BACKEND || trace.flush.id != redir.id) begin
          $display("  error: first flush after the redirect is not the back-end one");
          errors++;
        end
      end
      if (trace.s1_valid && trace.s1_pc == target && s1_at < 0) begin
        s1_at = cycle - 1;
      end
      if (fetch_req_valid && fetch_req_ready && fetch_req.pc == target && fetch_at < 0) begin
        fetch_at = cycle;
      end
    end
  end

  task automatic expect_after(string what, int at, int want_min, int want_max);
    if (at < 0 || at - accepted_at < want_min || at - accepted_at > want_max) begin
      $display("  error: %s at r + %0d, expected r + %0d to r + %0d", what, at - accepted_at,
               want_min, want_max);
      errors++;
    end
  endtask

  // Commit lanes of the first two blocks in program order, one lane per c.nop
  task automatic put_commits(int block, int first, int lanes);
    commit_valid = '0;
    commit = '0;
    for (int l = 0; l < lanes; l++) begin
      int b;
      int off;
      b = block + (first + l) / BlockParcels;
      off = (first + l) % BlockParcels;
      commit_valid[l] = 1'b1;
      commit[l].id = first_id + ftq_id_t'(b);
      commit[l].off = parcel_t'(off);
      commit[l].rvc = 1'b1;
      commit[l].last = delivered_last[b][off];
    end
  endtask

  // Offer a back-end redirect that keeps the named c.nop of the first block
  task automatic put_redirect(int off);
    redir = '0;
    redir.id = first_id;
    redir.off = parcel_t'(off);
    redir.rvc = 1'b1;
    redir.kind = BR_NONE;
    redir.target = pc_t'(64'h9000_0000 >> 1);
    redir.cause = CAUSE_SERIAL;
    redir.ctx = '{priv: PrivMachine, asid: '0};
    redir_valid = 1'b1;
  endtask

  // Break one back-end rule once and expect the named assertion to stop the run
  // Each lane and redirect is accepted in the cycle it is offered, because every ready output is
  // high after the reset sweep.
  task automatic break_rule(string illegal);
    while (delivered != '1 && cycle < TimeoutCycles) begin
      @(negedge clk);
    end
    if (delivered != '1) begin
      $display("illegal %s: the first two blocks were not delivered whole", illegal);
      $fatal(1);
    end
    $display("illegal %s: blocks %0d and %0d delivered, committing from offset 0", illegal,
             first_id, first_id + ftq_id_t'(1));
    if (!redir_ready || !commit_ready) begin
      $display("illegal %s: a back-end port is not ready", illegal);
      $fatal(1);
    end

    // Commit offsets 0 to 7 of the first block
    put_commits(0, 0, CommitWidth);
    @(negedge clk);
    put_commits(0, CommitWidth, CommitWidth);
    @(negedge clk);

    if (illegal == "redirect_committed") begin
      // Redirect at offset 2, which has committed
      commit_valid = '0;
      @(negedge clk);
      put_redirect(2);
      $display("illegal %s: redirect of committed offset 2 offered at cycle %0d", illegal, cycle);
    end else if (illegal == "commit_removed") begin
      // Commit up to offset 13
      put_commits(0, 2 * CommitWidth, CommitWidth);
      @(negedge clk);
      put_commits(0, 3 * CommitWidth, 2);
      @(negedge clk);

      // Commit offsets 14 and 15 and the first two of the next block beside a redirect at 15
      put_commits(0, 14, CommitWidth);
      put_redirect(15);
      $display(
          "illegal %s: commit of the next block with a redirect at offset 15 offered at cycle %0d",
          illegal, cycle);
    end else begin
      $display("illegal %s: unknown case", illegal);
      $fatal(1);
    end
    @(negedge clk);
    redir_valid  = 1'b0;
    commit_valid = '0;

    // Fail the run if no assertion stopped it
    repeat (20) @(negedge clk);
    $display("illegal %s: no assertion stopped the run", illegal);
    $fatal(1);
  endtask

  initial begin
    string illegal;

    reset_pc = pc_t'(64'h8000_0000 >> 1);
    redir_valid = 1'b0;
    redir = '0;
    resolve_valid = '0;
    resolve = '0;
    commit_valid = '0;
    commit = '0;
    accepted_at = -1;
    errors = 0;
    cycle = 0;
    seen = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    // Run one illegal case alone when asked
    if ($value$plusargs("illegal=%s", illegal)) begin
      break_rule(illegal);
    end

    // Redirect at a delivered instruction after a varying delay
    for (int k = 0; k < Redirects; k++) begin
      seen = 1'b0;
      while (!seen && cycle < TimeoutCycles) begin
        @(negedge clk);
      end
      repeat (3 + 5 * k) @(negedge clk);
      target = pc_t'((64'h9000_0000 + 64'h1000 * k) >> 1);
      redir = '0;
      redir.id = seen_id;
      redir.off = seen_off;
      redir.rvc = 1'b1;
      redir.kind = BR_NONE;
      redir.target = target;
      redir.cause = CAUSE_SERIAL;
      redir.ctx = '{priv: PrivMachine, asid: '0};
      redir_valid = 1'b1;
      @(negedge clk);
      redir_valid = 1'b0;
      repeat (8) @(negedge clk);

      // Check the latencies of the specification
      $display("redirect %0d accepted at cycle %0d: flush r + %0d, S1 r + %0d, fetch r + %0d", k,
               accepted_at, flush_at - accepted_at, s1_at - accepted_at, fetch_at - accepted_at);
      expect_after("flush broadcast", flush_at, 1, 1);
      expect_after("S1 for the target", s1_at, 2, 2);
      expect_after("first fetch request", fetch_at, 1, 3);
      accepted_at = -1;
    end

    $display("%0d redirects, %0d errors", Redirects, errors);
    if (errors == 0) begin
      $display("boundary timing: passed");
    end else begin
      $display("boundary timing: FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
