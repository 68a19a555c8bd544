// Instruction buffer checker binding

bind ol_ibuf ol_ibuf_checker #(
    .Entries (Entries),
    .InLanes (InLanes),
    .OutLanes(OutLanes)
) u_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .head_i     (head_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o && !flush_i.valid),
    .in_i       (in_i),
    .dec_valid_o(dec_valid_o),
    .dec_ready_i(dec_ready_i),
    .dec_o      (dec_o)
);
