// Instruction buffer and decode port

module ol_lpbuf
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type decode_t = ol_decode_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic      enable_i,
    input logic      clear_i,
    input ol_flush_t flush_i,
    input ftq_id_t   head_i,

    // From predecode
    input  logic [PredecWidth-1:0]    in_valid_i,
    output logic                      in_ready_o,
    input  decode_t [PredecWidth-1:0] in_i,

    // Decode port
    output logic [DecodeWidth-1:0]    dec_valid_o,
    input  logic                      dec_ready_i,
    output decode_t [DecodeWidth-1:0] dec_o,

    // Counted events
    output logic [2:0] ev_lpbuf_insns_o
);

endmodule
