// Tagged-table training writes and aging

module ol_update_tage
  import ol_pkg::*;
#(
    parameter  int unsigned Depth   = UpdateQueue,
    localparam int unsigned IdxBits = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic kill_i,
    input logic drop_i,

    // Arrival
    input  logic                        push_valid_i,
    input  logic       [   IdxBits-1:0] push_idx_i,
    input  ol_update_t                  push_upd_i,
    output logic       [TageTables-1:0] need_o,

    // Tagged-table training ports
    output ol_tage_upd_req_t [TageTables-1:0] req_o,
    input  ol_tage_upd_rsp_t [TageTables-1:0] rsp_i,

    // Completion
    output logic [TageTables-1:0]              done_o,
    output logic [TageTables-1:0][IdxBits-1:0] done_idx_o,
    output logic [TageTables-1:0]              silent_o,
    output logic                               hold_o
);

  localparam int unsigned CtrMax = (1 << TageCtrBits) - 1;
  localparam int unsigned UsefulMax = (1 << TageUsefulBits) - 1;

  typedef logic [TageCtrBits-1:0] ctr_t;
  typedef logic [TageUsefulBits-1:0] useful_t;
  typedef logic [TageAgingCountBits-1:0] aging_count_t;
  typedef logic [TageAgingCountBits:0] aging_sum_t;

  // Changes to one entry of a row
  typedef struct packed {
    logic train;
    logic useful_up;
    logic useful_down;
    logic alloc;
    logic useful_dec;
    logic taken;
  } entry_op_t;

  typedef struct packed {
    tage_tag_t       tag;
    entry_op_t [1:0] op;
  } work_t;

  // Apply one update's changes to a row
  function automatic tage_line_t tage_merge(work_t work, tage_line_t line);
    tage_line_t  result;
    tage_entry_t entry;
    entry_op_t   op;
    result = line;
    for (int s = 0; s < 2; s++) begin
      entry = line[s];
      op = work.op[s];
      if (op.alloc) begin
        entry.tag = work.tag;
        entry.ctr = op.taken ? ctr_t'(4) : ctr_t'(3);
        entry.u   = '0;
      end else if (op.useful_dec) begin
        if (entry.u != '0) begin
          entry.u = entry.u - useful_t'(1);
        end
      end else if (entry.tag == work.tag) begin
        if (op.train && op.taken && entry.ctr != ctr_t'(CtrMax)) begin
          entry.ctr = entry.ctr + ctr_t'(1);
        end else if (op.train && !op.taken && entry.ctr != '0) begin
          entry.ctr = entry.ctr - ctr_t'(1);
        end
        if (op.useful_up && entry.u != useful_t'(UsefulMax)) begin
          entry.u = entry.u + useful_t'(1);
        end else if (op.useful_down && entry.u != '0) begin
          entry.u = entry.u - useful_t'(1);
        end
      end
      result[s] = entry;
    end
    return result;
  endfunction

  // Halve the useful counters of a row
  function automatic tage_line_t tage_age(tage_line_t line);
    tage_line_t result;
    result = line;
    for (int s = 0; s < 2; s++) begin
      result[s].u = line[s].u >> 1;
    end
    return result;
  endfunction

  tage_pick_t [1:0] pick;
  work_t [TageTables-1:0] push_work;
  logic [1:0] aging_step;
  aging_count_t aging_count_q;
  aging_sum_t aging_sum;
  logic aging_wrap;
  logic [TageTables-1:0] aging_active_q;
  tage_row_t [TageTables-1:0] aging_row_q;
  logic [TageTables-1:0] aging_done;
  logic [TageTables-1:0] aging_head;
  logic [TageTables-1:0] hold;
  work_t [TageTables-1:0] head_work;
  tage_line_t [TageTables-1:0] head_data;
  tage_line_t [TageTables-1:0] merged;
  logic [TageTables-1:0] req_valid;
  logic [TageTables-1:0] req_write;
  tage_row_t [TageTables-1:0] req_row;
  logic [TageTables-1:0] unused_empty;

  // Decide each table's changes from the metadata, slot by slot
  always_comb begin
    logic found;
    logic outcome;
    push_work = '0;
    aging_step = '0;
    found = 1'b0;
    for (int t = 0; t < TageTables; t++) begin
      push_work[t].tag = push_upd_i.meta.tage.tag[t];
    end
    for (int s = 0; s < 2; s++) begin
      pick[s] = tage_pick(push_upd_i.meta.tage, s, push_upd_i.meta.bim_pred[s],
                          push_upd_i.meta.bim_hyst[s]);
      outcome = push_upd_i.cond_taken[s];
      if (push_upd_i.meta.tage_read && push_upd_i.cond_valid[s]) begin
        for (int t = 0; t < TageTables; t++) begin
          push_work[t].op[s].taken = outcome;

          // Train the provider and its useful counter
          if (pick[s].provider == tage_prov_t'(t + 1)) begin
            push_work[t].op[s].train = 1'b1;
            if (pick[s].prov_dir != pick[s].alt_dir) begin
              push_work[t].op[s].useful_up   = pick[s].prov_dir == outcome;
              push_work[t].op[s].useful_down = pick[s].prov_dir != outcome;
            end
          end

          // Train an alternate that was used
          if (pick[s].use_alt && pick[s].alt == tage_prov_t'(t + 1)) begin
            push_work[t].op[s].train = 1'b1;
          end
        end

        // Allocate above the provider, or age the candidates
        if (pick[s].dir != outcome && pick[s].provider != tage_prov_t'(TageTables)) begin
          found = 1'b0;
          for (int t = 0; t < TageTables; t++) begin
            if (tage_prov_t'(t + 1) > pick[s].provider && !found &&
                push_upd_i.meta.tage.u[s][t] == '0) begin
              push_work[t].op[s].alloc = 1'b1;
              found = 1'b1;
            end
          end
          if (!found) begin
            aging_step[s] = 1'b1;
            for (int t = 0; t < TageTables; t++) begin
              push_work[t].op[s].useful_dec = tage_prov_t'(t + 1) > pick[s].provider;
            end
          end
        end
      end
    end
    for (int t = 0; t < TageTables; t++) begin
      need_o[t] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        need_o[t] |= push_work[t].op[s].train || push_work[t].op[s].useful_up ||
            push_work[t].op[s].useful_down || push_work[t].op[s].alloc ||
            push_work[t].op[s].useful_dec;
      end
    end
  end

  // Count the aging steps of accepted updates and start a pass on the wrap. The sums and carries
  // are formed from the registered count, so the steps, which follow the commit, only pick.
  always_comb begin
    aging_sum_t [2:0] sums;
    for (int k = 0; k < 3; k++) begin
      sums[k] = {1'b0, aging_count_q} + aging_sum_t'(k);
    end
    if (&aging_step) begin
      aging_sum = sums[2];
    end else if (|aging_step) begin
      aging_sum = sums[1];
    end else begin
      aging_sum = sums[0];
    end
  end

  assign aging_wrap = push_valid_i && !kill_i && aging_sum[TageAgingCountBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aging_count_q  <= '0;
      aging_active_q <= '0;
      aging_row_q    <= '0;
    end else if (drop_i) begin
      aging_count_q  <= '0;
      aging_active_q <= '0;
      aging_row_q    <= '0;
    end else begin
      if (push_valid_i && !kill_i) begin
        aging_count_q <= aging_count_t'(aging_sum);
      end
      for (int t = 0; t < TageTables; t++) begin
        if (aging_wrap && aging_active_q == '0) begin
          aging_active_q[t] <= 1'b1;
          aging_row_q[t] <= '0;
        end else if (aging_done[t]) begin
          aging_row_q[t] <= aging_row_q[t] + tage_row_t'(1);
          if (aging_row_q[t] == '1) begin
            aging_active_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  // Run one port per table
  for (genvar t = 0; t < TageTables; t++) begin : g_table
    ol_update_port #(
        .Depth (Depth),
        .row_t (tage_row_t),
        .data_t(tage_line_t),
        .work_t(work_t)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .kill_i       (kill_i),
        .drop_i       (drop_i),
        .push_valid_i ({1'b0, push_valid_i && need_o[t]}),
        .push_idx_i   ({{IdxBits{1'b0}}, push_idx_i}),
        .push_row_i   ({tage_row_t'(0), push_upd_i.meta.tage.row[t]}),
        .push_work_i  ({work_t'(0), push_work[t]}),
        .idle_valid_i (aging_active_q[t]),
        .idle_row_i   (aging_row_q[t]),
        .idle_done_o  (aging_done[t]),
        .head_work_o  (head_work[t]),
        .head_data_o  (head_data[t]),
        .head_idle_o  (aging_head[t]),
        .merged_i     (merged[t]),
        .req_valid_o  (req_valid[t]),
        .req_write_o  (req_write[t]),
        .req_row_o    (req_row[t]),
        .gnt_i        (rsp_i[t].gnt),
        .rdata_valid_i(rsp_i[t].rdata_valid),
        .rdata_row_i  (rsp_i[t].rdata_row),
        .rdata_i      (rsp_i[t].rdata),
        .done_o       (done_o[t]),
        .done_idx_o   (done_idx_o[t]),
        .silent_o     (silent_o[t]),
        .hold_o       (hold[t]),
        .empty_o      (unused_empty[t])
    );

    // Merge the head update, or halve the useful counters of the aging row
    assign merged[t] = aging_head[t] ? tage_age(
        head_data[t]
    ) : tage_merge(
        head_work[t], head_data[t]
    );

    // Drive the table's port
    always_comb begin
      req_o[t] = '0;
      req_o[t].valid = req_valid[t];
      req_o[t].write = req_write[t];
      req_o[t].aging = req_write[t] && aging_head[t];
      req_o[t].row = req_row[t];
      if (req_write[t]) begin
        req_o[t].wdata = merged[t];
      end
    end
  end

  assign hold_o = |hold;

  // Assertions
`ifndef SYNTHESIS
  SweepEndsAging_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   drop_i |=> aging_count_q == '0 && aging_active_q == '0);

  AgingWriteIsAging_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (aging_done & ~aging_active_q) == '0);
`endif

endmodule
