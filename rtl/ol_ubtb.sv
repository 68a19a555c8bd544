// Micro-BTB

module ol_ubtb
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

    // S1 lookup
    input  logic        lookup_valid_i,
    input  pc_t         lookup_pc_i,
    output logic        lookup_hit_o,
    output ubtb_idx_t   lookup_idx_o,
    output ubtb_entry_t lookup_entry_o,

    // S3 fill or invalidate
    input logic       s3_valid_i,
    input pc_t        s3_pc_i,
    input ctx_id_t    s3_ctx_i,
    input logic       s3_btb_hit_i,
    input btb_set_t   s3_set_i,
    input btb_way_t   s3_way_i,
    input blk_desc_t  s3_desc_i,
    input logic [1:0] s3_dir_i,

    // BTB coherence
    input logic     inval_valid_i,
    input btb_set_t inval_set_i,
    input btb_way_t inval_way_i,

    // Counted events
    output logic read_o,
    output logic write_o
);

endmodule
