// Attaches the tpz_rmd assertions
bind tpz_rmd tpz_rmd_chk u_rmd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (ctu_in.valid),
    .in_ready    (ctu_in.ready),
    .in_desc     (ctu_in.desc),
    .in_pre      (ctu_in.pre),
    .out_valid   (ctu_out.valid),
    .out_ready   (ctu_out.ready),
    .out_desc    (ctu_out.desc),
    .out_pre     (ctu_out.pre),
    .out_half    (ctu_out.cand_half),
    .src_en      (src_rd.en),
    .src_addr    (src_rd.addr),
    .cand_en     (cand_rd.en),
    .cand_half   (cand_rd.half),
    .cand_release(cand_rd.release_valid),
    .cand_pu     (cand_rd.pu),
    .store_wr_en (write_pending),
    .wr_half     (wr_half),
    .half_busy   (half_busy)
);
