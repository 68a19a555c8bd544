// FTQ outcomes and commit update

module ol_ftq_outcome
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type redirect_t = ol_redirect_t,
    parameter type resolve_t = ol_resolve_t,
    localparam int unsigned Entries = Cfg.ftq_entries
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation and the final write at S4
    input logic             alloc_valid_i,
    input ftq_id_t          alloc_id_i,
    input logic             final_valid_i,
    input ftq_id_t          final_id_i,
    input pc_t              final_start_i,
    input slot_info_t [1:0] final_slots_i,
    input ctx_id_t          final_ctx_i,
    input ol_meta_t         final_meta_i,

    // Resolutions taken and the slots of their blocks
    input logic       [ResolvePorts-1:0]      resolve_fire_i,
    input resolve_t   [ResolvePorts-1:0]      resolve_i,
    input slot_info_t [ResolvePorts-1:0][1:0] resolve_slots_i,

    // Redirect taken and how it meets the named block
    // Only the named instruction and its outcome are read here
    input logic            redir_valid_i,
    input logic            backend_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input redirect_t       redir_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            redir_cond_i,
    input logic            redir_taken_i,
    input logic      [1:0] redir_slot_hit_i,

    // Retirement of the oldest entry
    input  ftq_id_t                  head_i,
    input  logic       [Entries-1:0] head_onehot_i,
    input  ftq_id_t                  head_next_i,
    input  blk_len_t                 head_len_i,
    input  logic                     retire_i,
    input  logic                     retire_read_i,
    output logic                     upd_valid_o,
    output ol_update_t               upd_o
);

  // Fields read only at retirement, kept in the metadata array
  typedef struct packed {
    pc_t              start;
    ctx_id_t          ctx;
    slot_info_t [1:0] slot;
    ol_meta_t         meta;
  } retire_row_t;

  localparam int unsigned RetireBits = $bits(retire_row_t);

  // Branch a back-end redirect cut the block at
  typedef struct packed {
    parcel_t  pos;
    br_kind_t kind;
    logic     rvc;
    pc_t      target;
  } new_branch_t;

  // Entry index of a block ID, dropping the wrap bit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ftq_idx_t idx_of(ftq_id_t id);
    return id[FtqIdxBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic meta_reread_q;
  retire_row_t retire_row;
  ftq_idx_t head_idx;

  assign head_idx = idx_of(head_i);

  // Select the entries each event writes
  logic [Entries-1:0] alloc_sel;
  logic [Entries-1:0] redir_sel;
  logic [ResolvePorts-1:0][Entries-1:0] resolve_sel;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      alloc_sel[e] = alloc_valid_i && idx_of(alloc_id_i) == ftq_idx_t'(e);
      redir_sel[e] = redir_valid_i && idx_of(redir_i.id) == ftq_idx_t'(e);
      for (int l = 0; l < ResolvePorts; l++) begin
        resolve_sel[l][e] = resolve_fire_i[l] && idx_of(resolve_i[l].id) == ftq_idx_t'(e);
      end
    end
  end

  // Match each resolution with the slots of its block
  logic [ResolvePorts-1:0][1:0] resolve_cond_hit;
  logic [ResolvePorts-1:0][1:0] resolve_target_hit;

  always_comb begin
    for (int l = 0; l < ResolvePorts; l++) begin
      for (int s = 0; s < 2; s++) begin
        logic hit;
        hit = resolve_slots_i[l][s].valid && resolve_slots_i[l][s].pos == resolve_i[l].off &&
            resolve_slots_i[l][s].kind == resolve_i[l].kind;
        resolve_cond_hit[l][s] = hit && resolve_i[l].kind == BR_COND;
        resolve_target_hit[l][s] = hit && is_indirect(resolve_i[l].kind);
      end
    end
  end

  // Only a back-end redirect of a branch reports an outcome
  logic [1:0] redir_cond_hit;
  logic [1:0] redir_target_hit;
  logic redir_new;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      redir_cond_hit[s] = backend_i && redir_cond_i && redir_slot_hit_i[s];
      redir_target_hit[s] = backend_i && !redir_i.cut_before && is_indirect(redir_i.kind) &&
          redir_slot_hit_i[s];
    end
  end
  assign redir_new = redir_taken_i && redir_slot_hit_i == 2'b00;

  // Record conditional outcomes
  // Outcomes stay in flops, because two resolutions and a redirect can write one entry in a cycle.
  logic [1:0] cond_valid_q[Entries];
  logic [1:0] cond_taken_q[Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) begin
        cond_valid_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        for (int s = 0; s < 2; s++) begin
          if (alloc_sel[e]) begin
            cond_valid_q[e][s] <= 1'b0;
          end
          for (int l = 0; l < ResolvePorts; l++) begin
            if (resolve_sel[l][e] && resolve_cond_hit[l][s]) begin
              cond_valid_q[e][s] <= 1'b1;
            end
          end
          if (redir_sel[e] && redir_cond_hit[s]) begin
            cond_valid_q[e][s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < 2; s++) begin
        for (int l = 0; l < ResolvePorts; l++) begin
          if (resolve_sel[l][e] && resolve_cond_hit[l][s]) begin
            cond_taken_q[e][s] <= resolve_i[l].taken;
          end
        end
        if (redir_sel[e] && redir_cond_hit[s]) begin
          cond_taken_q[e][s] <= redir_i.taken;
        end
      end
    end
  end

  // Record resolved indirect targets
  // Two resolutions and a redirect can each write a target in one cycle, so every writer has its
  // own register file and a per-entry source names the one written last.
  localparam int unsigned TargetSources = ResolvePorts + 1;
  localparam int unsigned RedirectSource = ResolvePorts;
  typedef logic [$clog2(TargetSources)-1:0] target_source_t;

  logic [Entries-1:0] target_valid_q;
  logic [Entries-1:0] target_slot_q;
  target_source_t target_source_q[Entries];
  target_source_t next_source[Entries];

  // Name the last writer of each target after this cycle
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      next_source[e] = target_source_q[e];
      for (int l = 0; l < ResolvePorts; l++) begin
        if (resolve_sel[l][e] && resolve_target_hit[l] != 2'b00) begin
          next_source[e] = target_source_t'(l);
        end
      end
      if (redir_sel[e] && redir_target_hit != 2'b00) begin
        next_source[e] = target_source_t'(RedirectSource);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_valid_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (alloc_sel[e]) begin
          target_valid_q[e] <= 1'b0;
        end
        for (int l = 0; l < ResolvePorts; l++) begin
          if (resolve_sel[l][e] && resolve_target_hit[l] != 2'b00) begin
            target_valid_q[e] <= 1'b1;
          end
        end
        if (redir_sel[e] && redir_target_hit != 2'b00) begin
          target_valid_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      for (int l = 0; l < ResolvePorts; l++) begin
        if (resolve_sel[l][e] && resolve_target_hit[l] != 2'b00) begin
          target_slot_q[e] <= resolve_target_hit[l][1];
        end
      end
      if (redir_sel[e] && redir_target_hit != 2'b00) begin
        target_slot_q[e] <= redir_target_hit[1];
      end
      target_source_q[e] <= next_source[e];
    end
  end

  // Record the branch a back-end redirect cut the block at
  logic [Entries-1:0] new_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (alloc_sel[e]) begin
          new_valid_q[e] <= 1'b0;
        end
        if (redir_sel[e] && backend_i) begin
          new_valid_q[e] <= redir_new;
        end
      end
    end
  end

  typedef logic [Entries-1:0] entry_mask_t;

  // Read a target file only while the head or the entry after it names it
  // A resolution of this cycle never meets the next retirement, and a redirect of this cycle is
  // forwarded, so the flags at the start of the cycle are enough.
  entry_mask_t head_near;
  logic [ResolvePorts-1:0] resolve_wanted;
  logic redirect_wanted;

  assign head_near = head_onehot_i | {head_onehot_i[Entries-2:0], head_onehot_i[Entries-1]};

  always_comb begin
    resolve_wanted  = '0;
    redirect_wanted = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (head_near[e]) begin
        for (int l = 0; l < ResolvePorts; l++) begin
          if (target_valid_q[e] && target_source_q[e] == target_source_t'(l)) begin
            resolve_wanted[l] = 1'b1;
          end
        end
        if (new_valid_q[e] ||
            (target_valid_q[e] && target_source_q[e] == target_source_t'(RedirectSource))) begin
          redirect_wanted = 1'b1;
        end
      end
    end
  end

  // Keep resolved targets in one register file per resolution lane, read for the next head
  // The interface has a resolution arrive strictly before its commit, so a write never meets the
  // read of the head it retires with, and the rows need no forwarding.
  typedef struct packed {
    logic rvc;
    pc_t  target;
  } resolve_row_t;

  logic [ResolvePorts-1:0] resolve_we;
  resolve_row_t [ResolvePorts-1:0] resolve_row;

  for (genvar l = 0; l < ResolvePorts; l++) begin : gen_resolve_file
    logic [$bits(resolve_row_t)-1:0] rdata;

    assign resolve_we[l] = resolve_fire_i[l] && resolve_target_hit[l] != 2'b00;

    ol_regfile #(
        .Depth(Entries),
        .Width($bits(resolve_row_t))
    ) u_target (
        .clk_i  (clk_i),
        .we_i   (resolve_we[l]),
        .waddr_i(idx_of(resolve_i[l].id)),
        .wdata_i({resolve_i[l].rvc, resolve_i[l].target}),
        .re_i   (retire_read_i && resolve_wanted[l]),
        .raddr_i(idx_of(head_next_i)),
        .rdata_o(rdata)
    );

    assign resolve_row[l] = resolve_row_t'(rdata);
  end

  // Keep the redirect's branch in a register file, read for the next head
  // A redirect and the commit of its block may meet in one cycle and retire the block in the
  // next, so a write to the row being read is forwarded. The row serves both the cut branch and
  // a redirected indirect target, because a later redirect of the block never cuts after the
  // earlier one.
  logic redir_we;
  new_branch_t redir_wdata;
  logic [$bits(new_branch_t)-1:0] redir_rdata;
  logic redir_forward_q;
  new_branch_t redir_forward_row_q;
  new_branch_t redir_row;

  assign redir_we = redir_valid_i && backend_i && (redir_new || redir_target_hit != 2'b00);
  assign redir_wdata = '{
          pos: redir_i.off,
          kind: redir_i.kind,
          rvc: redir_i.rvc,
          target: redir_i.target
      };

  ol_regfile #(
      .Depth(Entries),
      .Width($bits(new_branch_t))
  ) u_redirect (
      .clk_i  (clk_i),
      .we_i   (redir_we),
      .waddr_i(idx_of(redir_i.id)),
      .wdata_i(redir_wdata),
      .re_i   (retire_read_i && redirect_wanted),
      .raddr_i(idx_of(head_next_i)),
      .rdata_o(redir_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redir_forward_q <= 1'b0;
    end else begin
      redir_forward_q <= redir_we && idx_of(redir_i.id) == idx_of(head_next_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (redir_we) begin
      redir_forward_row_q <= redir_wdata;
    end
  end

  assign redir_row = redir_forward_q ? redir_forward_row_q : new_branch_t'(redir_rdata);

  // Metadata array, read for the next head ahead of its retirement
  // The block start, context and slots ride along, because only retirement reads them here and a
  // narrow read port is far smaller than one more read of the flop arrays.
  logic meta_we;
  logic meta_re;
  retire_row_t meta_wdata;
  logic [RetireBits-1:0] meta_rdata;

  assign meta_we = final_valid_i;
  assign meta_re = head_next_i != head_i || meta_reread_q;
  assign meta_wdata = '{
          start: final_start_i,
          ctx: final_ctx_i,
          slot: final_slots_i,
          meta: final_meta_i
      };

  ol_regfile #(
      .Depth(Entries),
      .Width(RetireBits)
  ) u_meta (
      .clk_i  (clk_i),
      .we_i   (meta_we),
      .waddr_i(idx_of(final_id_i)),
      .wdata_i(meta_wdata),
      .re_i   (meta_re),
      .raddr_i(idx_of(head_next_i)),
      .rdata_o(meta_rdata)
  );

  assign retire_row = retire_row_t'(meta_rdata);

  // Read the head row again after a write to it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_reread_q <= 1'b0;
    end else begin
      meta_reread_q <= meta_we && idx_of(final_id_i) == idx_of(head_next_i);
    end
  end

  // Read the retiring entry
  logic [1:0] head_cond_valid;
  logic [1:0] head_cond_taken;
  logic head_target_valid;
  logic head_target_slot;
  target_source_t head_target_source;
  logic head_target_rvc;
  pc_t head_target;
  logic head_new_valid;
  new_branch_t head_new;

  always_comb begin
    head_cond_valid = '0;
    head_cond_taken = '0;
    head_target_valid = 1'b0;
    head_target_slot = 1'b0;
    head_target_source = '0;
    head_new_valid = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (head_onehot_i[e]) begin
        head_cond_valid |= cond_valid_q[e];
        head_cond_taken |= cond_taken_q[e];
        head_target_valid |= target_valid_q[e];
        head_target_slot |= target_slot_q[e];
        head_target_source |= target_source_q[e];
        head_new_valid |= new_valid_q[e];
      end
    end
  end

  // Register the target source of the next head as one-hot selects
  // The source is taken after this cycle's writes, so the target compare of the retirement starts
  // at the file outputs instead of behind a 32-way select of the source flags.
  typedef logic [TargetSources-1:0] source_mask_t;
  entry_mask_t  head_next_onehot;
  source_mask_t head_source_d;
  source_mask_t head_source_q;

  assign head_next_onehot = retire_i ? {head_onehot_i[Entries-2:0], head_onehot_i[Entries-1]} :
      head_onehot_i;

  always_comb begin
    head_source_d = '0;
    for (int e = 0; e < Entries; e++) begin
      if (head_next_onehot[e]) begin
        head_source_d |= source_mask_t'(1) << next_source[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_source_q <= '0;
    end else begin
      head_source_q <= head_source_d;
    end
  end

  // Take the target from the file its last writer used
  always_comb begin
    head_target_rvc = 1'b0;
    head_target = '0;
    for (int l = 0; l < ResolvePorts; l++) begin
      if (head_source_q[l]) begin
        head_target_rvc |= resolve_row[l].rvc;
        head_target |= resolve_row[l].target;
      end
    end
    if (head_source_q[RedirectSource]) begin
      head_target_rvc |= redir_row.rvc;
      head_target |= redir_row.target;
    end
  end
  assign head_new = redir_row;

  // Form the commit update of the retiring entry
  pc_t head_start;
  slot_info_t [1:0] head_slots;
  logic [1:0] head_below;
  parcel_t target_pos;
  br_kind_t target_kind;
  pc_t predicted_target;
  logic indirect_new;
  logic recorded_new;

  assign head_start = retire_row.start;
  assign head_slots = retire_row.slot;
  assign target_pos = head_slots[head_target_slot].pos;
  assign target_kind = head_slots[head_target_slot].kind;
  assign predicted_target = retire_row.meta.itt.target;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      head_below[s] = head_slots[s].valid && blk_len_t'(head_slots[s].pos) < head_len_i;
    end
  end

  // The recorded slot was a valid indirect slot of the final prediction, which never changes
  logic indirect_resolved;
  logic indirect_cut;

  assign indirect_resolved = head_target_valid && head_below[head_target_slot];
  assign indirect_new = indirect_resolved && head_target != predicted_target;
  assign recorded_new = head_new_valid && blk_len_t'(head_new.pos) < head_len_i;
  assign indirect_cut = recorded_new && is_indirect(head_new.kind);

  always_comb begin
    upd_o = '0;
    upd_o.src = UPD_COMMIT;
    upd_o.start = head_start;
    upd_o.ctx = retire_row.ctx;
    upd_o.slot = head_slots;
    for (int s = 0; s < 2; s++) begin
      upd_o.cond_valid[s] = head_below[s] && head_slots[s].kind == BR_COND && head_cond_valid[s];
      upd_o.cond_taken[s] = upd_o.cond_valid[s] && head_cond_taken[s];
    end
    if (recorded_new) begin
      upd_o.new_valid = 1'b1;
      upd_o.new_pos = head_new.pos;
      upd_o.new_kind = head_new.kind;
      upd_o.new_rvc = head_new.rvc;
      upd_o.new_target = head_new.target;
      upd_o.new_taken = 1'b1;
    end else if (indirect_new) begin
      upd_o.new_valid = 1'b1;
      upd_o.new_pos = target_pos;
      upd_o.new_kind = target_kind;
      upd_o.new_rvc = head_target_rvc;
      upd_o.new_target = head_target;
      upd_o.new_taken = 1'b1;
    end

    // Give the indirect tables the actual target
    if (indirect_cut) begin
      upd_o.ind_valid  = 1'b1;
      upd_o.ind_pos    = head_new.pos;
      upd_o.ind_target = head_new.target;
    end else if (indirect_resolved) begin
      upd_o.ind_valid  = 1'b1;
      upd_o.ind_pos    = target_pos;
      upd_o.ind_target = head_target;
    end
    upd_o.meta = retire_row.meta;
  end

  assign upd_valid_o = retire_i &&
      (upd_o.new_valid || upd_o.cond_valid != 2'b00 || (upd_o.ind_valid && upd_o.meta.itt.read));

  // Assertions
`ifndef SYNTHESIS
  RetireMetaFresh_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_i |-> !meta_reread_q && !(meta_we && idx_of(
      final_id_i
  ) == head_idx));
  RetireReadEnabled_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> $past(retire_read_i));
  HeadSourceRegistered_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_target_valid |-> head_source_q == source_mask_t'(1) << head_target_source);
  UpdateOnRetire_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_o |-> retire_i);

  // Target rows are fresh when their block retires
  for (genvar l = 0; l < ResolvePorts; l++) begin : gen_target_asserts
    ResolveRowFresh_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) resolve_we[l] && idx_of(
        resolve_i[l].id
    ) == idx_of(
        head_next_i
    ) |=> !retire_i);
  end
  RedirectRowShared_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_i && recorded_new && indirect_resolved |->
      head_target_source != target_source_t'(RedirectSource));
`endif

endmodule
