// Checker binds for tpz_out
bind tpz_out tpz_out_chk u_out_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctu_valid     (ctu_in.valid),
    .ctu_ready     (ctu_in.ready),
    .ctu_info      (ctu_in.info),
    .fs_half       (fs_rd.half),
    .fs_release    (fs_rd.release_valid),
    .fs_recon_en   (fs_rd.recon_en),
    .fs_level_en   (fs_rd.level_en),
    .fs_dl_en      (fs_rd.dl_en),
    .fs_dl_addr    (fs_rd.dl_addr),
    .pic_done_valid(pic_done.valid),
    .pic_done_tag  (pic_done.tag),
    .syn_tdata     (syn_tdata),
    .syn_tvalid    (syn_tvalid),
    .syn_tready    (syn_tready),
    .syn_tlast     (syn_tlast),
    .syn_tuser     (syn_tuser),
    .rec_tdata     (rec_tdata),
    .rec_tvalid    (rec_tvalid),
    .rec_tready    (rec_tready),
    .rec_tlast     (rec_tlast),
    .rec_tuser     (rec_tuser),
    .syn_issue     (u_syn.issue),
    .syn_credit_ok (u_syn.credit_ok),
    .rec_issue     (u_rec.issue),
    .rec_credit_ok (u_rec.credit_ok),
    .width_left    (width_left),
    .height_left   (height_left)
);

bind tpz_out_fifo tpz_out_fifo_chk #(
    .Depth (Depth),
    .CountW(CountW)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
