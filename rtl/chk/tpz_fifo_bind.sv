// Checker bind for every register FIFO
bind tpz_fifo tpz_fifo_chk #(
    .Depth (Depth),
    .CountW(CountW)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
