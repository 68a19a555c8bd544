// Return stack

module ol_ras
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic    enable_i,
    input logic    clear_i,
    input ctx_id_t ctx_i,

    // Speculative top
    output pc_t      top_o,
    output ras_ptr_t top_ptr_o,

    // S3 operation
    input logic    s3_valid_i,
    input ftq_id_t s3_id_i,
    input ras_op_t s3_op_i,
    input pc_t     s3_push_i,

    // Restore
    input  ol_flush_t flush_i,
    output pc_t       restore_pc_o,

    // Commit
    input logic    retire_valid_i,
    input ftq_id_t retire_id_i
);

endmodule
