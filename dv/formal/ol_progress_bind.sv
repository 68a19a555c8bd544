// Training progress checker binding

bind ol_update ol_progress_checker #(
    .Depth(QueueDepth)
) u_progress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (enable_i),
    .discard_i     (discard_i),
    .sweep_i       (sweep_i),
    .commit_valid_i(commit_valid_i),
    .commit_i      (commit_i),
    .decode_valid_i(decode_valid_i),
    .commit_drop_o (commit_drop_o),
    .decode_drop_o (decode_drop_o),
    .btb_req_o     (btb_req_o),
    .btb_rsp_i     (btb_rsp_i),
    .bim_req_o     (bim_req_o),
    .bim_rsp_i     (bim_rsp_i),
    .tage_req_o    (tage_req_o),
    .tage_rsp_i    (tage_rsp_i),
    .sc_req_o      (sc_req_o),
    .sc_rsp_i      (sc_rsp_i),
    .itt_req_o     (itt_req_o),
    .itt_rsp_i     (itt_rsp_i),
    .hold_o        (hold_o),
    .bim_silent_o  (bim_silent_o),
    .tage_silent_o (tage_silent_o),
    .sc_silent_o   (sc_silent_o),
    .itt_silent_o  (itt_silent_o),
    .commit_need   (commit_need)
);
