// Global and path history

module ol_hist
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic clear_i,

    // Current state
    output ol_ckpt_t                 cur_o,
    output logic [GhistUsedBits-1:0] ghist_o,

    // S1 push and checkpoint write
    input logic       push_valid_i,
    input ftq_id_t    push_id_i,
    input logic [1:0] push_cnt_i,
    input logic [1:0] push_bits_i,
    input logic       path_push_i,
    input logic [1:0] path_bits_i,

    // Restore from a stage copy or from the checkpoint array
    input ol_flush_t flush_i,
    input ol_ckpt_t  stage_ckpt_i
);

endmodule
