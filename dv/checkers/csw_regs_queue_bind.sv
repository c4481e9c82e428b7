bind csw_regs_queue csw_regs_queue_checker u_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .dispatch(dispatch),
    .queue_count(queue_count_reg)
);
