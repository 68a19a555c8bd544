// Loop predictor rules binding

bind ol_loop ol_loop_rules #(
    .Records(Records)
) u_rules (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s3_valid_i    (s3_valid_i),
    .s3_id_i       (s3_id_i),
    .flush_i       (flush_i),
    .retire_valid_i(retire_valid_i),
    .retire_id_i   (retire_id_i)
);
