bind csw_private csw_cover_private_checker #(
    .LANES(LANES),
    .SHARED_BINS(SHARED_BINS),
    .PRIV_BINS(PRIV_BINS)
) u_cover_private (
    .clk(clk),
    .rst_n(rst_n),
    .lane_private(lane_private),
    .upd_bin(upd_bin),
    .upd_marker(upd_marker),
    .beat_present(beat_present),
    .issue_flush(issue_flush),
    .issue_sweep_flush(issue_sweep_flush),
    .issue_end_flush(issue_end_flush),
    .flush_word(flush_word),
    .end_start(end_start),
    .sweep_remaining_reg(sweep_remaining_reg),
    .lane_crossed(lane_crossed)
);
