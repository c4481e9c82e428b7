bind csw_write_retire csw_write_retire_checker #(
    .PENDING_DEPTH(PENDING_DEPTH),
    .JOB_DEPTH(JOB_DEPTH),
    .SUMMARY_WIDTH(SUMMARY_WIDTH)
) u_write_retire_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_job_end(push_job_end),
    .push_summary(push_summary),
    .push_ready(push_ready),
    .summary_ready(summary_ready),
    .bresp(bresp),
    .bvalid(bvalid),
    .bready(bready),
    .retire_now(retire_now),
    .retire_valid(retire_valid),
    .retire_write_error(retire_write_error),
    .retire_summary(retire_summary),
    .pending_level(pending_level),
    .summary_level(summary_level)
);
