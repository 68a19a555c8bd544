// FTQ checker binding

bind ol_ftq ol_ftq_checker #(
    .Entries(Entries)
) u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ready_i          (ready_i),
    .alloc_ready_o    (alloc_ready_o),
    .alloc_id_o       (alloc_id_o),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_mark_i     (alloc_mark_i),
    .s3_valid_i       (s3_valid_i),
    .s3_id_i          (s3_id_i),
    .s3_mark_i        (s3_mark_i),
    .final_valid_i    (final_valid_i),
    .final_id_i       (final_id_i),
    .ovr_s3_i         (ovr_s3_i),
    .ovr_s4_i         (ovr_s4_i),
    .dec_redir_valid_i(dec_redir_valid_i),
    .dec_redir_i      (dec_redir_i),
    .redir_valid_i    (redir_valid_i),
    .redir_i          (redir_i),
    .flush_o          (flush_o),
    .commit_valid_i   (commit_valid_i),
    .commit_i         (commit_i),
    .fetch_req_valid_o(fetch_req_valid_o),
    .fetch_req_ready_i(fetch_req_ready_i),
    .fetch_req_o      (fetch_req_o),
    .fetch_kill_o     (fetch_kill_o),
    .fetch_rsp_fire_i (fetch_rsp_fire_i),
    .rsp_id_o         (rsp_id_o),
    .head_o           (head_o),
    .upd_valid_o      (upd_valid_o),
    .retire_valid_o   (retire_valid_o),
    .retire_id_o      (retire_id_o)
);
