// Corrector training writes

module ol_update_sc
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
    input  logic                     push_valid_i,
    input  logic       [IdxBits-1:0] push_idx_i,
    input  ol_update_t               push_upd_i,
    output logic                     need_o,

    // Corrector training port
    output ol_sc_upd_req_t req_o,
    input  ol_sc_upd_rsp_t rsp_i,

    // Completion
    output logic               done_o,
    output logic [IdxBits-1:0] done_idx_o,
    output logic               silent_o,
    output logic               hold_o,
    output logic               empty_o
);

  typedef logic signed [ScFieldBits-1:0] field_t;

  // Field choice and outcome per slot
  typedef struct packed {
    logic [1:0] train;
    logic [1:0] tage_dir;
    logic [1:0] taken;
  } work_t;

  // Count each trained field towards its outcome, saturating at -32 and +31
  function automatic sc_line_t sc_merge(work_t work, sc_line_t line);
    sc_line_t result;
    field_t   field;
    int       at;
    result = line;
    for (int s = 0; s < 2; s++) begin
      at = 2 * s + int'(work.tage_dir[s]);
      field = field_t'(line[at]);
      if (work.train[s] && work.taken[s] && field < field_t'(ScCtrMax)) begin
        field = field + field_t'(1);
      end else if (work.train[s] && !work.taken[s] && field > -field_t'(ScCtrMax + 1)) begin
        field = field - field_t'(1);
      end
      result[at] = field;
    end
    return result;
  endfunction

  work_t push_work;
  work_t head_work;
  sc_line_t head_data;
  sc_line_t merged;
  logic req_valid;
  logic req_write;
  sram_row_t req_row;
  logic unused_idle;
  logic unused_head_idle;

  // Train the slots the corrector was used for
  assign push_work = '{
          train: push_upd_i.cond_valid & push_upd_i.meta.sc.used,
          tage_dir: push_upd_i.meta.tage_dir,
          taken: push_upd_i.cond_taken
      };
  assign need_o = |push_work.train;

  // Run the port
  ol_update_port #(
      .Depth (Depth),
      .row_t (sram_row_t),
      .data_t(sc_line_t),
      .work_t(work_t)
  ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .drop_i       (drop_i),
      .push_valid_i ({1'b0, push_valid_i && need_o}),
      .push_idx_i   ({{IdxBits{1'b0}}, push_idx_i}),
      .push_row_i   ({sram_row_t'(0), push_upd_i.meta.sc.row}),
      .push_work_i  ({work_t'(0), push_work}),
      .idle_valid_i (1'b0),
      .idle_row_i   ('0),
      .idle_done_o  (unused_idle),
      .head_work_o  (head_work),
      .head_data_o  (head_data),
      .head_idle_o  (unused_head_idle),
      .merged_i     (merged),
      .req_valid_o  (req_valid),
      .req_write_o  (req_write),
      .req_row_o    (req_row),
      .gnt_i        (rsp_i.gnt),
      .rdata_valid_i(rsp_i.rdata_valid),
      .rdata_row_i  (rsp_i.rdata_row),
      .rdata_i      (rsp_i.rdata),
      .done_o       (done_o),
      .done_idx_o   (done_idx_o),
      .silent_o     (silent_o),
      .hold_o       (hold_o),
      .empty_o      (empty_o)
  );

  assign merged = sc_merge(head_work, head_data);

  // Drive the corrector port
  always_comb begin
    req_o = '0;
    req_o.valid = req_valid;
    req_o.write = req_write;
    req_o.row = req_row;
    if (req_write) begin
      req_o.wdata = merged;
    end
  end

  // The port's background rewrite is not used here
  logic unused_port;
  assign unused_port = ^{unused_idle, unused_head_idle};

endmodule
