// Indirect-table training writes

module ol_update_itt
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
    input  logic                          push_valid_i,
    input  logic       [     IdxBits-1:0] push_idx_i,
    input  ol_update_t                    push_upd_i,
    output logic       [IttageTables-1:0] need_o,

    // Indirect-table training ports
    output ol_itt_upd_req_t [IttageTables-1:0] req_o,
    input  ol_itt_upd_rsp_t [IttageTables-1:0] rsp_i,

    // Completion
    output logic [IttageTables-1:0]              done_o,
    output logic [IttageTables-1:0][IdxBits-1:0] done_idx_o,
    output logic [IttageTables-1:0]              silent_o,
    output logic                                 hold_o,
    output logic                                 empty_o
);

  localparam int unsigned ProvBits = $clog2(IttageTables + 1);

  typedef logic [IttTargetBits-1:0] itt_target_t;
  typedef logic [ProvBits-1:0] prov_t;

  // One table's change, with the fields of a new entry
  typedef struct packed {
    itt_tag_t    tag;
    ctx_id_t     ctx;
    itt_target_t target;
    logic        train;
    logic        alloc;
    logic        useful_clear;
  } work_t;

  // Apply one update's change to an entry
  function automatic itt_entry_t itt_merge(work_t work, itt_entry_t entry);
    itt_entry_t result;
    result = entry;
    if (work.alloc) begin
      result = '{
          valid: 1'b1,
          tag: work.tag,
          ctx: work.ctx,
          target: work.target,
          conf: 2'd0,
          u: 1'b0
      };
    end else if (work.useful_clear) begin
      result.u = 1'b0;
    end else if (work.train && entry.valid && entry.tag == work.tag && entry.ctx == work.ctx) begin
      if (entry.target == work.target) begin
        if (entry.conf != 2'd3) begin
          result.conf = entry.conf + 2'd1;
        end
        result.u = 1'b1;
      end else if (entry.conf == 2'd0) begin
        result.target = work.target;
      end else begin
        result.conf = entry.conf - 2'd1;
      end
    end
    return result;
  endfunction

  prov_t provider;
  logic active;
  logic mispredicted;
  work_t [IttageTables-1:0] push_work;
  work_t [IttageTables-1:0] head_work;
  itt_entry_t [IttageTables-1:0] head_data;
  itt_entry_t [IttageTables-1:0] merged;
  logic [IttageTables-1:0] req_valid;
  logic [IttageTables-1:0] req_write;
  itt_row_t [IttageTables-1:0] req_row;
  logic [IttageTables-1:0] hold;
  logic [IttageTables-1:0] empty;
  logic [IttageTables-1:0] unused_idle;
  logic [IttageTables-1:0] unused_head_idle;

  // Find the provider, the hitting table with the longest history
  always_comb begin
    provider = '0;
    for (int j = 0; j < IttageTables; j++) begin
      if (push_upd_i.meta.itt.hit[j]) begin
        provider = prov_t'(j + 1);
      end
    end
  end

  // Decide each table's change from the metadata
  assign active = push_upd_i.ind_valid && push_upd_i.meta.itt.read;
  assign mispredicted = push_upd_i.meta.itt.target != push_upd_i.ind_target &&
      push_upd_i.ind_target[VaddrBits-1:IttTargetBits+1] ==
      push_upd_i.start[VaddrBits-1:IttTargetBits+1] && provider != prov_t'(IttageTables);

  always_comb begin
    logic found;
    found = 1'b0;
    for (int j = 0; j < IttageTables; j++) begin
      push_work[j] = '{
          tag: push_upd_i.meta.itt.tag[j],
          ctx: push_upd_i.ctx,
          target: push_upd_i.ind_target[IttTargetBits:1],
          train: active && provider == prov_t'(j + 1),
          alloc: 1'b0,
          useful_clear: 1'b0
      };
      if (active && mispredicted && prov_t'(j + 1) > provider && !found &&
          !push_upd_i.meta.itt.u[j]) begin
        push_work[j].alloc = 1'b1;
        found = 1'b1;
      end
    end
    for (int j = 0; j < IttageTables; j++) begin
      push_work[j].useful_clear = active && mispredicted && !found && prov_t'(j + 1) > provider;
      need_o[j] = push_work[j].train || push_work[j].alloc || push_work[j].useful_clear;
    end
  end

  // Run one port per table, each with its own copy of the context and target. The tables finish
  // an update in different cycles, so one shared copy would need a read port per table.
  for (genvar j = 0; j < IttageTables; j++) begin : g_table
    ol_update_port #(
        .Depth (Depth),
        .row_t (itt_row_t),
        .data_t(itt_entry_t),
        .work_t(work_t)
    ) u_port (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .kill_i       (kill_i),
        .drop_i       (drop_i),
        .push_valid_i ({1'b0, push_valid_i && need_o[j]}),
        .push_idx_i   ({{IdxBits{1'b0}}, push_idx_i}),
        .push_row_i   ({itt_row_t'(0), push_upd_i.meta.itt.row[j]}),
        .push_work_i  ({work_t'(0), push_work[j]}),
        .idle_valid_i (1'b0),
        .idle_row_i   ('0),
        .idle_done_o  (unused_idle[j]),
        .head_work_o  (head_work[j]),
        .head_data_o  (head_data[j]),
        .head_idle_o  (unused_head_idle[j]),
        .merged_i     (merged[j]),
        .req_valid_o  (req_valid[j]),
        .req_write_o  (req_write[j]),
        .req_row_o    (req_row[j]),
        .gnt_i        (rsp_i[j].gnt),
        .rdata_valid_i(rsp_i[j].rdata_valid),
        .rdata_row_i  (rsp_i[j].rdata_row),
        .rdata_i      (rsp_i[j].rdata),
        .done_o       (done_o[j]),
        .done_idx_o   (done_idx_o[j]),
        .silent_o     (silent_o[j]),
        .hold_o       (hold[j]),
        .empty_o      (empty[j])
    );

    assign merged[j] = itt_merge(head_work[j], head_data[j]);

    // Drive the table's port
    always_comb begin
      req_o[j] = '0;
      req_o[j].valid = req_valid[j];
      req_o[j].write = req_write[j];
      req_o[j].row = req_row[j];
      if (req_write[j]) begin
        req_o[j].wdata = merged[j];
      end
    end
  end

  assign hold_o = |hold;

  // The port's background rewrite is not used here
  logic unused_port;
  assign unused_port = ^{unused_idle, unused_head_idle};
  assign empty_o = &empty;

endmodule
