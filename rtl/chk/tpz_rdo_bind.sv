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
    .block_ctx({u_lane1.alloc_ctx, u_lane0.alloc_ctx}),
    .first_beat({
      u_lane1.pred_beat.valid && u_lane1.pred_beat.first,
      u_lane0.pred_beat.valid && u_lane0.pred_beat.first
    }),
    .first_ctx({u_lane1.pred_beat.ctx, u_lane0.pred_beat.ctx}),
    .block_done({u_lane1.recon_done, u_lane0.recon_done}),
    .done_ctx({u_lane1.recon_ctx, u_lane0.recon_ctx}),
    .turn_chain({u_lane1.turn_chain, u_lane0.turn_chain}),
    .turn_bg({u_lane1.turn_go, u_lane0.turn_go}),
    .turn_mark({u_lane1.u_sched.turn_mask[0], u_lane0.u_sched.turn_mask[0]}),
    .unturn_chain({u_lane1.unturn_chain, u_lane0.unturn_chain}),
    .unturn_bg({u_lane1.unturn_go, u_lane0.unturn_go}),
    .unturn_mark({u_lane1.u_sched.unturn_mask[0], u_lane0.u_sched.unturn_mask[0]}),
    .loop_first_beat({u_lane1.u_loop.pred_beat.valid, u_lane0.u_loop.pred_beat.valid}),
    .loop_done({u_lane1.u_loop.recon_done, u_lane0.u_loop.recon_done}),
    .loop_take({u_lane1.loop_take, u_lane0.loop_take}),
    .loop_take_ctx({u_lane1.u_loop.alloc_ctx, u_lane0.u_loop.alloc_ctx}),
    .loop_held({
      u_lane1.u_loop.u_orig.hit != '0
          && u_lane1.u_loop.u_orig.have[u_lane1.u_loop.take_entry][u_lane1.u_loop.take_word],
      u_lane0.u_loop.u_orig.hit != '0
          && u_lane0.u_loop.u_orig.have[u_lane0.u_loop.take_entry][u_lane0.u_loop.take_word]
    }),
    .loop_start({u_lane1.u_loop.start, u_lane0.u_loop.start}),
    .loop_start_ctx({u_lane1.u_loop.queue[0].ctx, u_lane0.u_loop.queue[0].ctx}),
    .read_clash({
      u_lane1.block_cache_req.valid && u_lane1.loop_cache_req.valid,
      u_lane0.block_cache_req.valid && u_lane0.loop_cache_req.valid
    })
);
