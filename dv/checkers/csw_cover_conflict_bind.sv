bind csw_conflict csw_cover_conflict_checker #(
    .LANES(LANES),
    .BANKS(BANKS)
) u_cover_conflict (
    .clk(clk),
    .rst_n(rst_n),
    .a_valid(a_valid),
    .a_free(a_free),
    .a_marker(a_marker),
    .a_lanes(a_lanes),
    .a_side(a_side),
    .same_group(same_group),
    .a_head(a_head),
    .c_valid_reg(c_valid_reg),
    .c_marker_reg(c_marker_reg),
    .c_done(c_done),
    .c_left(c_left),
    .c_bank_reg(c_bank_reg),
    .marker_room(marker_room),
    .queue_count(queue_count),
    .queue_free(queue_free),
    .bank_valid(bank_valid),
    .bank_ready(bank_ready)
);
