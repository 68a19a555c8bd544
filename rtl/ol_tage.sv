// Direction predictor

module ol_tage
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type upd_req_t = ol_bim_upd_req_t,
    parameter type upd_rsp_t = ol_bim_upd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input ol_sweep_t sweep_i,

    // S1 read, S2 result
    input logic rd_valid_i,
    // The bimodal index uses the low half of the block start only
    /* verilator lint_off UNUSEDSIGNAL */
    input pc_t rd_pc_i,
    // The folded histories index the tagged tables, which this build does not hold yet
    input ol_ckpt_t rd_ckpt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ol_dir_rsp_t rsp_o,

    // Training port
    input  upd_req_t upd_req_i,
    output upd_rsp_t upd_rsp_o,

    // Trace and counted events
    output logic                           wr_valid_o,
    output sram_row_t                      wr_row_o,
    output logic      [    BimRowBits-1:0] wr_pred_o,
    output logic      [BimHystRowBits-1:0] wr_hyst_o,
    output logic      [               2:0] read_count_o,
    output logic      [               1:0] write_count_o
);

  localparam int unsigned BimRows = Cfg.sram_rows;
  localparam int unsigned PredBits = Cfg.bim_entries / Cfg.sram_rows;
  localparam int unsigned HystBits = Cfg.bim_hyst_entries / Cfg.sram_rows;
  localparam int unsigned PredSelBits = $clog2(PredBits);
  localparam int unsigned HystSelBits = $clog2(HystBits);
  localparam int unsigned BimMacros = 2;

  typedef logic [BimIdxBits-1:0] bim_idx_t;
  typedef logic [PredSelBits-1:0] pred_sel_t;

  // Port arbitration: sweep, then prediction read, then training
  logic sweep_write;
  logic pred_read;
  logic train_read;
  logic train_write;

  assign sweep_write = sweep_i.valid && sweep_i.mask.tage;
  assign pred_read = rd_valid_i && enable_i && !sweep_write;
  assign upd_rsp_o.gnt = enable_i && !pred_read && !sweep_write;
  assign train_read = upd_req_i.valid && !upd_req_i.write && upd_rsp_o.gnt;
  assign train_write = upd_req_i.valid && upd_req_i.write && upd_rsp_o.gnt;

  // S1 bimodal index of slot 0
  bim_idx_t rd_idx;

  assign rd_idx = {bim_block_of(rd_pc_i), 1'b0};

  // Drive the bimodal macros
  logic macro_req;
  logic macro_we;
  sram_row_t macro_row;
  logic [PredBits-1:0] pred_wdata;
  logic [HystBits-1:0] hyst_wdata;
  logic [PredBits-1:0] pred_rdata;
  logic [HystBits-1:0] hyst_rdata;

  assign macro_req = sweep_write || pred_read || train_read || train_write;
  assign macro_we  = sweep_write || train_write;

  always_comb begin
    if (sweep_write) begin
      macro_row  = sweep_i.row;
      pred_wdata = '0;
      hyst_wdata = '1;
    end else if (pred_read) begin
      macro_row  = rd_idx[BimIdxBits-1:PredSelBits];
      pred_wdata = upd_req_i.pred;
      hyst_wdata = upd_req_i.hyst;
    end else begin
      macro_row  = upd_req_i.row;
      pred_wdata = upd_req_i.pred;
      hyst_wdata = upd_req_i.hyst;
    end
  end

  ol_sram_sp #(
      .Depth(BimRows),
      .Width(PredBits)
  ) u_bim_pred (
      .clk_i  (clk_i),
      .req_i  (macro_req),
      .we_i   (macro_we),
      .addr_i (macro_row),
      .wdata_i(pred_wdata),
      .rdata_o(pred_rdata)
  );

  ol_sram_sp #(
      .Depth(BimRows),
      .Width(HystBits)
  ) u_bim_hyst (
      .clk_i  (clk_i),
      .req_i  (macro_req),
      .we_i   (macro_we),
      .addr_i (macro_row),
      .wdata_i(hyst_wdata),
      .rdata_o(hyst_rdata)
  );

  // Carry the read to S2
  logic s2_valid_q;
  pred_sel_t s2_sel_q;
  logic train_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_sel_q     <= '0;
      train_read_q <= 1'b0;
    end else begin
      s2_valid_q   <= pred_read;
      train_read_q <= train_read;
      if (pred_read) begin
        s2_sel_q <= rd_idx[PredSelBits-1:0];
      end
    end
  end

  // Select the bimodal counters of both slots
  logic [1:0] bim_pred;
  logic [1:0] bim_hyst;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      bim_pred[s] = pred_rdata[s2_sel_q|pred_sel_t'(s)];
      bim_hyst[s] = hyst_rdata[s2_sel_q[PredSelBits-1-:HystSelBits]];
    end
  end

  // S2 result, the bimodal alone while no tagged table is present
  always_comb begin
    rsp_o = '0;
    if (s2_valid_q) begin
      rsp_o.dir = bim_pred;
      rsp_o.bim_pred = bim_pred;
      rsp_o.bim_hyst = bim_hyst;
    end
  end

  // Training read data
  assign upd_rsp_o.rdata_valid = train_read_q;
  assign upd_rsp_o.pred = pred_rdata;
  assign upd_rsp_o.hyst = hyst_rdata;

  // Trace and counted events, training writes only as for the BTB
  assign wr_valid_o = train_write;
  assign wr_row_o = macro_row;
  assign wr_pred_o = pred_wdata;
  assign wr_hyst_o = hyst_wdata;
  assign read_count_o = pred_read || train_read ? 3'(BimMacros) : '0;
  assign write_count_o = train_write ? 2'(BimMacros) : '0;

  // Check parameters
  if (PredBits != BimRowBits || HystBits != BimHystRowBits || BimRows != SramRows) begin : gen_size_check
    $error("ol_tage needs the package bimodal sizes");
  end

`ifndef SYNTHESIS
  // Assertions
  NoReadInSweep_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_write |-> !(rd_valid_i && enable_i));
  GrantAlone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_rsp_o.gnt |-> !pred_read && !sweep_write);
  ReadData_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_read |=> upd_rsp_o.rdata_valid);
  OneAccess_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sweep_write, pred_read, train_read, train_write}
  ));
`endif

endmodule
