bind csw_desc_queue csw_desc_queue_checker #(
    .DEPTH(DEPTH),
    .ENTRY_WIDTH(ENTRY_WIDTH)
) u_desc_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_entry(push_entry),
    .dispatch(dispatch),
    .push_dropped(push_dropped),
    .queue_full(queue_full),
    .queue_count(queue_count),
    .candidate_load(candidate_load),
    .candidate_valid(candidate_valid),
    .candidate_entry(candidate_entry)
);
