// Attaches the tpz_pre assertions
bind tpz_pre tpz_pre_chk u_pre_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ctu_in.valid),
    .in_ready (ctu_in.ready),
    .in_desc  (ctu_in.desc),
    .out_valid(ctu_out.valid),
    .out_ready(ctu_out.ready),
    .out_desc (ctu_out.desc),
    .out_pre  (ctu_out.pre),
    .ds_en    (ds_rd.en),
    .ds_addr  (ds_rd.addr)
);
