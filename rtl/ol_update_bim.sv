// Bimodal training writes

module ol_update_bim
  import ol_pkg::*;
#(
    parameter type bim_req_t = ol_bim_upd_req_t,
    parameter type bim_rsp_t = ol_bim_upd_rsp_t,
    parameter int unsigned Depth = UpdateQueue,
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

    // Bimodal training port
    output bim_req_t req_o,
    input  bim_rsp_t rsp_i,

    // Completion
    output logic               done_o,
    output logic [IdxBits-1:0] done_idx_o,
    output logic               silent_o,
    output logic               hold_o,
    output logic               empty_o
);

  localparam int unsigned PredSelBits = $clog2(BimRowBits);
  localparam int unsigned HystSelBits = $clog2(BimHystRowBits);
  localparam int unsigned BlockSelBits = PredSelBits - 1;

  typedef logic [BlockSelBits-1:0] block_sel_t;

  // Counter position in the row and the outcomes
  typedef struct packed {
    block_sel_t sel;
    logic [1:0] cond_valid;
    logic [1:0] cond_taken;
  } work_t;

  typedef struct packed {
    logic [BimRowBits-1:0]     pred;
    logic [BimHystRowBits-1:0] hyst;
  } data_t;

  // Train the counters in slot order, the two slots share a hysteresis bit
  function automatic data_t bim_merge(work_t work, data_t data);
    data_t                   result;
    logic  [PredSelBits-1:0] pred_sel;
    logic  [HystSelBits-1:0] hyst_sel;
    logic  [            1:0] counter;
    result = data;
    for (int s = 0; s < 2; s++) begin
      pred_sel = {work.sel, 1'(s)};
      hyst_sel = pred_sel[PredSelBits-1:PredSelBits-HystSelBits];
      if (work.cond_valid[s]) begin
        counter = {result.pred[pred_sel], result.hyst[hyst_sel]};
        if (work.cond_taken[s] && counter != 2'd3) begin
          counter = counter + 2'd1;
        end else if (!work.cond_taken[s] && counter != 2'd0) begin
          counter = counter - 2'd1;
        end
        result.pred[pred_sel] = counter[1];
        result.hyst[hyst_sel] = counter[0];
      end
    end
    return result;
  endfunction

  logic [BimIdxBits-2:0] block;
  logic [1:0] push_valid;
  logic [1:0][IdxBits-1:0] push_idx;
  sram_row_t [1:0] push_row;
  work_t [1:0] push_work;
  work_t head_work;
  data_t head_data;
  data_t rdata;
  data_t merged;
  logic req_valid;
  logic req_write;
  sram_row_t req_row;
  logic unused_idle;
  logic unused_head_idle;

  // Split the counter index into row and position
  assign block = bim_block_of(push_upd_i.start);
  assign need_o = |push_upd_i.cond_valid;
  assign push_valid = {1'b0, push_valid_i && need_o};
  assign push_idx = {{IdxBits{1'b0}}, push_idx_i};
  assign push_row = {sram_row_t'(0), sram_row_t'(block[BimIdxBits-2:BlockSelBits])};
  assign push_work[0] = '{
          sel: block[BlockSelBits-1:0],
          cond_valid: push_upd_i.cond_valid,
          cond_taken: push_upd_i.cond_taken
      };
  assign push_work[1] = '0;
  assign rdata = '{pred: rsp_i.pred, hyst: rsp_i.hyst};

  // Run the port
  ol_update_port #(
      .Depth (Depth),
      .row_t (sram_row_t),
      .data_t(data_t),
      .work_t(work_t)
  ) u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .drop_i       (drop_i),
      .push_valid_i (push_valid),
      .push_idx_i   (push_idx),
      .push_row_i   (push_row),
      .push_work_i  (push_work),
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
      .rdata_i      (rdata),
      .done_o       (done_o),
      .done_idx_o   (done_idx_o),
      .silent_o     (silent_o),
      .hold_o       (hold_o),
      .empty_o      (empty_o)
  );

  assign merged = bim_merge(head_work, head_data);

  // Drive the bimodal port
  always_comb begin
    req_o = '0;
    req_o.valid = req_valid;
    req_o.write = req_write;
    req_o.row = req_row;
    if (req_write) begin
      req_o.pred = merged.pred;
      req_o.hyst = merged.hyst;
    end
  end

  // The port's background rewrite is not used here
  logic unused_port;
  assign unused_port = ^{unused_idle, unused_head_idle};

endmodule
