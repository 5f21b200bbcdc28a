// fifo checkers
bind om_acl_queue om_fifo_sva #(
    .DEPTH_BITS(DEPTH_BITS)
) u_om_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

bind om_acl_queue om_fifo_order_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_BITS(DEPTH_BITS)
) u_om_fifo_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty)
);
