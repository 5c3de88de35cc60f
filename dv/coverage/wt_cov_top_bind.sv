// Cover points of the receive path, the verdict and the drop counters, built into coverage builds only

bind wt_rx_parser wt_cov_parser #(
    .hdr_t(hdr_t),
    .opt_t(opt_t)
) u_cov_parser (
    .clk      (clk),
    .rst_n    (rst_n),
    .hdr_valid(hdr_valid),
    .hdr      (hdr),
    .opt_valid(opt_valid),
    .opt      (opt)
);

bind wt_cookie wt_cov_cookie #(
    .req_t(req_t),
    .rsp_t(rsp_t),
    .cfg_t(cfg_t)
) u_cov_cookie (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_req   (in_req),
    .cfg      (cfg),
    .out_valid(out_valid),
    .out_rsp  (out_rsp)
);

bind wt_verdict_classify wt_cov_verdict u_cov_verdict (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid   (valid_s2),
    .column  (frame_s2.column),
    .action  (engaged.action),
    .class_id(engaged.class_id),
    .drop    (engaged.drop)
);

bind wt_ctrl wt_cov_drops #(
    .verdict_events_t(verdict_events_t),
    .host_events_t   (host_events_t),
    .synack_events_t (synack_events_t)
) u_cov_drops (
    .clk           (clk),
    .rst_n         (rst_n),
    .verdict_events(verdict_events),
    .host_events   (host_events),
    .synack_events (synack_events)
);
