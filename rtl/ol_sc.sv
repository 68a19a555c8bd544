// Statistical corrector

module ol_sc
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type sc_req_t = ol_sc_upd_req_t,
    parameter type sc_rsp_t = ol_sc_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      filter_i,
    // Only the corrector bit of the sweep mask is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_sweep_t sweep_i,
    input logic      clear_i,

    // S2 read, S3 data
    input  logic     rd_valid_i,
    input  logic     rd_filtered_i,
    input  pc_t      rd_pc_i,
    output sc_line_t rdata_o,

    // Threshold training at retire
    input  logic       retire_valid_i,
    input  logic       upd_valid_i,
    input  ol_update_t upd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output sc_thr_t    thr_o,

    // Training port
    input  sc_req_t upd_req_i,
    output sc_rsp_t upd_rsp_o,

    // Trace and counted events
    output logic      wr_valid_o,
    output sram_row_t wr_row_o,
    output sc_line_t  wr_data_o,
    output logic      read_o,
    output logic      write_o
);

  localparam int unsigned Rows = Cfg.sram_rows;
  localparam sc_thr_t ThrReset = sc_thr_t'(ScThrReset);
  localparam sc_thr_t ThrMin = sc_thr_t'(ScThrMin);
  localparam sc_thr_t ThrMax = '1;

  // Port arbitration: sweep, then prediction read, then training
  // A training write to the row that prediction reads is granted, and the read returns the
  // written row, because the one-port macro cannot do both. A filtered read takes no part and
  // returns nothing. While CTRL.FILTER is clear it is made only in a cycle without training.
  logic sweep_write;
  logic pred_read;
  logic pred_made;
  logic pred_used;
  sram_row_t pred_row;
  logic same_row;
  logic train_read;
  logic train_write;

  assign sweep_write = sweep_i.valid && sweep_i.mask.sc;
  assign pred_read = rd_valid_i && enable_i && !sweep_write;
  assign pred_used = pred_read && !rd_filtered_i;
  assign pred_made = pred_used || (pred_read && !filter_i && !train_read && !train_write);
  assign pred_row = sc_row_of(rd_pc_i);
  assign same_row = upd_req_i.valid && upd_req_i.write && upd_req_i.row == pred_row;
  assign upd_rsp_o.gnt = enable_i && !sweep_write && (!pred_used || same_row);
  assign train_read = upd_req_i.valid && !upd_req_i.write && upd_rsp_o.gnt;
  assign train_write = upd_req_i.valid && upd_req_i.write && upd_rsp_o.gnt;

  // Drive the macro
  logic macro_req;
  logic macro_we;
  sram_row_t macro_row;
  sc_line_t macro_wdata;
  sc_line_t macro_rdata;

  assign macro_req = sweep_write || pred_made || train_read || train_write;
  assign macro_we = sweep_write || train_write;
  assign macro_wdata = sweep_write ? '0 : upd_req_i.wdata;

  always_comb begin
    if (sweep_write) begin
      macro_row = sweep_i.row;
    end else if (pred_used || !(train_read || train_write)) begin
      macro_row = pred_row;
    end else begin
      macro_row = upd_req_i.row;
    end
  end

  ol_sram_sp #(
      .Depth(Rows),
      .Width($bits(sc_line_t))
  ) u_bias (
      .clk_i  (clk_i),
      .req_i  (macro_req),
      .we_i   (macro_we),
      .addr_i (macro_row),
      .wdata_i(macro_wdata),
      .rdata_o(macro_rdata)
  );

  // Carry the read to the next cycle
  logic pred_read_q;
  logic read_q;
  logic forward_q;
  sram_row_t read_row_q;
  sc_line_t forward_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_read_q    <= 1'b0;
      read_q         <= 1'b0;
      forward_q      <= 1'b0;
      read_row_q     <= '0;
      forward_data_q <= '0;
    end else begin
      pred_read_q <= pred_used;
      read_q      <= pred_used || train_read;
      forward_q   <= pred_used && train_write;
      if (pred_used || train_read) begin
        read_row_q <= macro_row;
      end
      if (pred_used && train_write) begin
        forward_data_q <= upd_req_i.wdata;
      end
    end
  end

  // Return the read data
  sc_line_t read_data;

  assign read_data = forward_q ? forward_data_q : macro_rdata;
  assign rdata_o = pred_read_q ? read_data : '0;
  assign upd_rsp_o.rdata_valid = read_q;
  assign upd_rsp_o.rdata_row = read_row_q;
  assign upd_rsp_o.rdata = read_data;

  // Train the threshold at retire, slot 0 first
  logic thr_train;
  sc_thr_t thr_q;
  sc_thr_t thr_d;

  assign thr_train = retire_valid_i && upd_valid_i && enable_i;

  always_comb begin
    thr_d = thr_q;
    for (int s = 0; s < 2; s++) begin
      if (thr_train && upd_i.cond_valid[s] && upd_i.meta.sc.used[s] &&
          upd_i.meta.sc.reversed[s]) begin
        if (upd_i.cond_taken[s] == upd_i.meta.sc.sc_dir[s]) begin
          thr_d = thr_d == ThrMin ? ThrMin : thr_d - sc_thr_t'(1);
        end else begin
          thr_d = thr_d == ThrMax ? ThrMax : thr_d + sc_thr_t'(1);
        end
      end
    end
  end

  // Reset the threshold with the flush clear, and hold it through the sweep whatever retires
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= ThrReset;
    end else if (clear_i || sweep_write) begin
      thr_q <= ThrReset;
    end else begin
      thr_q <= thr_d;
    end
  end

  // Drive the threshold port from flops of its own
  // The copy holds the complement of the threshold, which keeps synthesis from merging it with
  // thr_q, so that the port flops carry no load of the training logic.
  sc_thr_t thr_inverse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_inverse_q <= ~ThrReset;
    end else if (clear_i || sweep_write) begin
      thr_inverse_q <= ~ThrReset;
    end else begin
      thr_inverse_q <= ~thr_d;
    end
  end

  assign thr_o = ~thr_inverse_q;

  // Trace and counted events, macro operations as performed
  assign wr_valid_o = train_write;
  assign wr_row_o = macro_row;
  assign wr_data_o = upd_req_i.wdata;
  assign read_o = macro_req && !macro_we;
  assign write_o = train_write;

  // Check parameters
  if (Rows != SramRows || ScFields * ScFieldBits != $bits(sc_line_t)) begin : gen_size_check
    $error("ol_sc needs the package corrector sizes");
  end

`ifndef SYNTHESIS
  // Assertions
  NoReadInSweep_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_write |-> !(rd_valid_i && enable_i));
  ReadGrantedFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_read |-> !pred_used && !sweep_write);
  WriteGrantedFreeOrSame_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_write |-> !sweep_write && (!pred_used || upd_req_i.row == pred_row));
  NoGrantWhenOff_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> !upd_rsp_o.gnt);
  ReadData_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_used || train_read |=> upd_rsp_o.rdata_valid);
  ReadDataOnlyAfterRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_rsp_o.rdata_valid |-> $past(
      pred_used || train_read
  ));
  OneMacroAccess_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sweep_write, pred_made && !train_write, train_read, train_write}
  ));
  FilteredYields_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_read && rd_filtered_i |-> upd_rsp_o.gnt);
  FilteredMacroOff_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_read && rd_filtered_i && (filter_i || upd_req_i.valid) |-> !pred_made);
  FilteredMadeWhenFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_read && rd_filtered_i && !filter_i && !upd_req_i.valid |-> macro_req);
  FilteredNoData_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pred_read && rd_filtered_i && !train_read |=> rdata_o == '0 &&
                   !upd_rsp_o.rdata_valid);
  ThresholdInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) thr_q >= ThrMin);
  ThresholdCopy_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) thr_o == thr_q);
  UpdateWithRetire_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i |-> retire_valid_i);
`endif

endmodule
