bind csw_ccl_stats csw_ccl_stats_checker #(
    .LABELS(LABELS),
    .OUTPUT_DEPTH(OUTPUT_DEPTH)
) u_stats_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_kind(cmd_kind),
    .cmd_label(cmd_label),
    .cmd_fresh(cmd_fresh),
    .cmd_payload({cmd_row, cmd_area, cmd_xmin, cmd_xmax, cmd_sum_x, cmd_sum_x2, cmd_sum_value}),
    .cmd_read_error(cmd_read_error),
    .cmd_label_overflow(cmd_label_overflow),
    .rec_valid(rec_valid),
    .rec_ready(rec_ready),
    .rec_marker(rec_marker),
    .rec_read_error(rec_read_error),
    .rec_label_overflow(rec_label_overflow),
    .rec_record(output_record),
    .reserved(reserved_reg),
    .buffered(output_count),
    // Emits and markers are the two kinds with bit 1 set
    .outputs_in_flight(
        {4'd0, s1_valid_reg && s1_kind_reg[1]} + {4'd0, s2_valid_reg && s2_kind_reg[1]} +
        {4'd0, s3_valid_reg && s3_kind_reg[1]} + {4'd0, p_valid_reg && p_kind_reg[1]} +
        {4'd0, q_valid_reg && q_kind_reg[1]}),
    .output_push(q_emit || q_marker),
    .output_push_ready(output_push_ready),
    .merge_marker(q_marker),
    .merge_commit(q_commit_reg),
    .merge_adjacent(q_adjacent_reg),
    .accumulator_empty(accumulator_reg == EMPTY_RECORD),
    .forward_select({p_from_history2_reg, p_from_history1_reg, p_from_write_reg}),
    .merge_gather(q_gather)
);
