// FTQ commit tracking

module ol_ftq_commit
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type redirect_t = ol_redirect_t,
    parameter type commit_t = ol_commit_t,
    parameter type resolve_t = ol_resolve_t,
    localparam int unsigned Entries = Cfg.ftq_entries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // Queue state
    input ftq_id_t                head_i,
    input ftq_id_t                used_i,
    input logic                   retire_i,
    input logic     [Entries-1:0] alloc_sel_i,
    input blk_len_t [Entries-1:0] len_i,
    input logic     [Entries-1:0] cut_i,
    input logic     [Entries-1:0] contiguous_i,
    // Final flags are read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [Entries-1:0] final_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Redirect and flush of this cycle
    // Only the block, instruction and cut fields of a redirect are read here
    input logic      redir_take_i,
    input logic      backend_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input redirect_t redir_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input blk_len_t  redir_cut_i,
    input logic      redir_whole_i,
    input logic      flush_take_i,
    input ftq_id_t   flush_tail_i,

    // Resolutions taken, read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     [ResolvePorts-1:0] resolve_fire_i,
    input resolve_t [ResolvePorts-1:0] resolve_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit lanes
    input  logic    [CommitWidth-1:0] commit_valid_i,
    input  commit_t [CommitWidth-1:0] commit_i,
    output logic    [    Entries-1:0] done_o,
    output logic    [            2:0] ev_commit_insns_o
);

  // Entry index of a block ID, dropping the wrap bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ftq_idx_t idx_of(ftq_id_t id);
    return id[FtqIdxBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Age of a block ID relative to the oldest entry
  function automatic ftq_id_t age_of(ftq_id_t id, ftq_id_t base);
    return id - base;
  endfunction

  // Commit progress of the youngest block with a committed instruction
  logic progress_valid_q;
  ftq_id_t progress_id_q;
  blk_len_t progress_q;
  logic [Entries-1:0] done_q;

  // Commit lanes, after a redirect of the same cycle
  logic [CommitWidth-1:0] commit_fire;
  logic [CommitWidth-1:0] commit_ends_block;
  blk_len_t [CommitWidth-1:0] commit_end;
  blk_len_t [CommitWidth-1:0] commit_len;
  logic redir_empties;
  blk_len_t redir_progress;

  always_comb begin
    for (int l = 0; l < CommitWidth; l++) begin
      commit_fire[l] = commit_valid_i[l] && ready_i;
      commit_end[l]  = blk_len_t'(commit_i[l].off) + insn_parcels(commit_i[l].rvc);
      commit_len[l]  = len_i[idx_of(commit_i[l].id)];
      if (redir_take_i && redir_i.id == commit_i[l].id) begin
        commit_len[l] = redir_cut_i;
      end
      commit_ends_block[l] = commit_fire[l] && (commit_i[l].last || commit_end[l] >= commit_len[l]);
    end
  end

  // Retire a cut block with nothing left to commit
  assign redir_progress = progress_valid_q && progress_id_q == redir_i.id ? progress_q : '0;
  assign redir_empties  = redir_take_i && !redir_whole_i && redir_cut_i <= redir_progress;

  // Carry the overhang of an instruction that straddles out of its block into the next block
  logic [CommitWidth-1:0] carry_valid;
  logic [CommitWidth-1:0] carry_empties;
  ftq_id_t [CommitWidth-1:0] carry_id;
  blk_len_t [CommitWidth-1:0] carry;

  always_comb begin
    for (int l = 0; l < CommitWidth; l++) begin
      logic next_cut;
      blk_len_t next_len;
      carry_id[l] = commit_i[l].id + ftq_id_t'(1);
      carry[l] = commit_end[l] - commit_len[l];
      carry_valid[l] = commit_fire[l] && commit_end[l] > commit_len[l] &&
          age_of(carry_id[l], head_i) < used_i && contiguous_i[idx_of(carry_id[l])];
      next_cut = cut_i[idx_of(carry_id[l])];
      next_len = len_i[idx_of(carry_id[l])];
      if (redir_take_i && redir_i.id == carry_id[l]) begin
        next_cut = 1'b1;
        next_len = redir_cut_i;
      end

      // Empty only a cut block, because an uncut block that holds just the half is removed whole
      carry_empties[l] = carry_valid[l] && next_cut && carry[l] >= next_len;
    end
  end

  // Track commit progress
  logic progress_valid_d;
  ftq_id_t progress_id_d;
  blk_len_t progress_d;

  always_comb begin
    progress_valid_d = progress_valid_q && !(retire_i && progress_id_q == head_i);
    progress_id_d = progress_id_q;
    progress_d = progress_q;
    for (int l = 0; l < CommitWidth; l++) begin
      if (commit_fire[l]) begin
        progress_valid_d = 1'b1;
        progress_id_d = carry_valid[l] ? carry_id[l] : commit_i[l].id;
        progress_d = carry_valid[l] ? carry[l] : commit_end[l];
      end
    end

    // Forget a carried half whose block a flush removes
    if (flush_take_i && age_of(progress_id_d, head_i) >= age_of(flush_tail_i, head_i)) begin
      progress_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_valid_q <= 1'b0;
      progress_id_q <= '0;
      progress_q <= '0;
    end else begin
      progress_valid_q <= progress_valid_d;
      progress_id_q <= progress_id_d;
      progress_q <= progress_d;
    end
  end

  // Mark the entries with nothing left to commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (alloc_sel_i[e]) begin
          done_q[e] <= 1'b0;
        end
        if (redir_take_i && idx_of(redir_i.id) == ftq_idx_t'(e) && redir_empties) begin
          done_q[e] <= 1'b1;
        end
        for (int l = 0; l < CommitWidth; l++) begin
          if (carry_empties[l] && idx_of(carry_id[l]) == ftq_idx_t'(e)) begin
            done_q[e] <= 1'b1;
          end
        end
        for (int l = 0; l < CommitWidth; l++) begin
          if (commit_ends_block[l] && idx_of(commit_i[l].id) == ftq_idx_t'(e)) begin
            done_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  assign done_o = done_q;

  // Count committed instructions
  always_comb begin
    ev_commit_insns_o = '0;
    for (int l = 0; l < CommitWidth; l++) begin
      ev_commit_insns_o = ev_commit_insns_o + 3'(commit_fire[l]);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  ftq_id_t redir_age;
  ftq_id_t commit_age[CommitWidth];
  ftq_idx_t commit_idx[CommitWidth];
  logic [2:0] commit_branches;

  assign redir_age = age_of(redir_i.id, head_i);

  always_comb begin
    commit_branches = '0;
    for (int l = 0; l < CommitWidth; l++) begin
      commit_age[l]   = age_of(commit_i[l].id, head_i);
      commit_idx[l]   = idx_of(commit_i[l].id);
      commit_branches = commit_branches + 3'(commit_fire[l] && commit_i[l].branch);
    end
  end

  RedirectNotCommitted_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      backend_i && progress_valid_q |-> redir_age > age_of(
      progress_id_q, head_i
  ) || (redir_i.id == progress_id_q && blk_len_t'(redir_i.off) >= progress_q));

  // Commits stay inside their blocks, older than any redirect
  for (genvar l = 0; l < CommitWidth; l++) begin : gen_commit_asserts
    CommitLive_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_fire[l] |-> commit_age[l] < used_i && final_i[commit_idx[l]] &&
        !done_q[commit_idx[l]] && blk_len_t'(commit_i[l].off) < commit_len[l]);
    CommitNotRemoved_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        backend_i && commit_fire[l] |-> commit_age[l] < redir_age ||
        (commit_i[l].id == redir_i.id && (commit_i[l].off < redir_i.off ||
        (commit_i[l].off == redir_i.off && !redir_i.cut_before))));
    if (l > 0) begin : gen_order
      CommitContiguous_A :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          commit_valid_i[l] |-> commit_valid_i[l-1]);
      CommitInOrder_A :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          commit_fire[l] |-> commit_age[l] > commit_age[l-1] ||
          (commit_i[l].id == commit_i[l-1].id && commit_i[l].off > commit_i[l-1].off));
    end
  end

  // Resolutions of conditional and indirect branches arrive in a cycle before their commit
  ftq_id_t progress_age;

  assign progress_age = age_of(progress_id_q, head_i);

  for (genvar l = 0; l < ResolvePorts; l++) begin : gen_resolve_asserts
    ftq_id_t resolve_age;
    logic checked_kind;
    logic same_block;
    logic committed;
    logic committing;

    assign resolve_age = age_of(resolve_i[l].id, head_i);
    assign checked_kind = resolve_i[l].kind == BR_COND || is_indirect(resolve_i[l].kind);
    assign same_block = resolve_i[l].id == progress_id_q;
    assign committed = progress_valid_q && (resolve_age < progress_age ||
        (same_block && blk_len_t'(resolve_i[l].off) < progress_q));

    always_comb begin
      committing = 1'b0;
      for (int k = 0; k < CommitWidth; k++) begin
        if (commit_fire[k] && (commit_age[k] > resolve_age ||
            (commit_i[k].id == resolve_i[l].id && commit_i[k].off >= resolve_i[l].off))) begin
          committing = 1'b1;
        end
      end
    end

    ResolveBeforeCommit_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        resolve_fire_i[l] && checked_kind |-> !committed && !committing);
  end

  CommitAfterProgress_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_fire[0] && progress_valid_q |->
      (commit_i[0].id == progress_id_q && blk_len_t'(commit_i[0].off) >= progress_q) ||
      (commit_i[0].id != progress_id_q && done_q[idx_of(
      progress_id_q
  )]));
  CommitTwoBranches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_branches <= 3'd2);
`endif

endmodule
