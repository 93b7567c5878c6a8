// Checker bind for every register FIFO
bind tpz_fifo tpz_fifo_chk #(
    .Width (Width),
    .Depth (Depth),
    .CountW(CountW)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .count    (count)
);
