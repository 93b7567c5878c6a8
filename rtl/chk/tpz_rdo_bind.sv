// Checker binding for tpz_rdo
bind tpz_rdo tpz_rdo_chk u_rdo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctu_valid(ctu_in.valid),
    .ctu_ready(ctu_in.ready),
    .ctu_desc(ctu_in.desc),
    .src_en(src_rd.en),
    .src_slot(src_rd.slot),
    .src_addr(src_rd.addr),
    .release_valid(slot_free.release_valid),
    .release_slot(slot_free.release_slot),
    .job_valid({job1.valid, job0.valid}),
    .job_ready({job1.ready, job0.ready}),
    .job({job1.job, job0.job}),
    .result_valid({result1.valid, result0.valid}),
    .result_ready({result1.ready, result0.ready}),
    .result({result1.result, result0.result}),
    .commit_valid({commit1.valid, commit0.valid}),
    .commit_ready({commit1.ready, commit0.ready}),
    .commit({commit1.commit, commit0.commit}),
    .commit_done({commit1.done, commit0.done}),
    .fs_en({fs_wr1.en, fs_wr0.en}),
    .fs_half({fs_wr1.half, fs_wr0.half}),
    .block_take({u_lane1.accept, u_lane0.accept}),
    .first_beat({
      u_lane1.pred_beat.valid && u_lane1.pred_beat.first,
      u_lane0.pred_beat.valid && u_lane0.pred_beat.first
    }),
    .block_done({u_lane1.recon_done, u_lane0.recon_done}),
    .loop_first_beat({u_lane1.u_loop.pred_beat.valid, u_lane0.u_loop.pred_beat.valid}),
    .loop_done({u_lane1.u_loop.recon_done, u_lane0.u_loop.recon_done}),
    .read_clash({
      u_lane1.block_cache_req.valid && u_lane1.loop_cache_req.valid,
      u_lane0.block_cache_req.valid && u_lane0.loop_cache_req.valid
    }),
    .borrow({u_lane1.loop_out.borrow.valid, u_lane0.loop_out.borrow.valid}),
    .lend({u_lane1.loop_out.lend, u_lane0.loop_out.lend})
);
