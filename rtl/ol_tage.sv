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
    input  logic        rd_valid_i,
    input  pc_t         rd_pc_i,
    input  ol_ckpt_t    rd_ckpt_i,
    output ol_dir_rsp_t rsp_o,

    // Training port
    input  upd_req_t upd_req_i,
    output upd_rsp_t upd_rsp_o,

    // Trace and counted events
    output logic                      wr_valid_o,
    output sram_row_t                 wr_row_o,
    output logic [BimRowBits-1:0]     wr_pred_o,
    output logic [BimHystRowBits-1:0] wr_hyst_o,
    output logic [2:0]                read_count_o,
    output logic [1:0]                write_count_o
);

endmodule
