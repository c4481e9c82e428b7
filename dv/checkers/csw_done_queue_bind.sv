bind csw_done_queue csw_done_queue_checker #(
    .DEPTH(DEPTH),
    .ALLOC_WIDTH(ALLOC_WIDTH),
    .RETIRE_WIDTH(RETIRE_WIDTH)
) u_done_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_fields(alloc_fields),
    .entry_free(entry_free),
    .retire_valid(retire_valid),
    .retire_fields(retire_fields),
    .retire_accept(retire_accept),
    .retire_alloc_fields(retire_alloc_fields),
    .pop(pop),
    .done_count(done_count),
    .busy(busy),
    .head_valid(head_valid),
    .head_alloc_fields(head_alloc_fields),
    .head_retire_fields(head_retire_fields)
);
