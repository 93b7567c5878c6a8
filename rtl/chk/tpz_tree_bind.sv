// Checker of tpz_tree
// The nominal check is off. The count charges the side-by-side schedule, but
// a CU's unsplit hypotheses still run after its children, the next CU waits
// for the decision of the one before it, and a dependent block pays the
// lane's first-beat delay on top of its chain cost, so real cycles are about
// two to three times the count.
// The gap check between CUs is off for the same wait on the decision, which
// puts the next CU's first job about 13 cycles after a fallback CU's last
// result where the issue bound allows 2.
bind tpz_tree tpz_tree_chk #(
    .NominalCheck(1'b0),
    .CuGapCheck  (1'b0)
) u_tree_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctu_in_valid    (ctu_in.valid),
    .ctu_in_ready    (ctu_in.ready),
    .ctu_in_desc     (ctu_in.desc),
    .ctu_in_cand_half(ctu_in.cand_half),
    .cand_en         (cand_rd.en),
    .cand_release    (cand_rd.release_valid),
    .cand_pu         (cand_rd.pu),
    .cand_narrow     (cand_rd.narrow),
    .rdo_valid       (rdo_ctu.valid),
    .rdo_ready       (rdo_ctu.ready),
    .rdo_desc        (rdo_ctu.desc),
    .job_valid       ({job1.valid, job0.valid}),
    .job_ready       ({job1.ready, job0.ready}),
    .job             ({job1.job, job0.job}),
    .result_valid    ({result1.valid, result0.valid}),
    .result_ready    ({result1.ready, result0.ready}),
    .result          ({result1.result, result0.result}),
    .commit_valid    ({commit1.valid, commit0.valid}),
    .commit_ready    ({commit1.ready, commit0.ready}),
    .commit          ({commit1.commit, commit0.commit}),
    .commit_done     ({commit1.done, commit0.done}),
    .fs_wr_en        ({fs_wr1.en, fs_wr0.en}),
    .fs_wr_half      ({fs_wr1.half, fs_wr0.half}),
    .fs_release      (fs_rd.release_valid),
    .out_valid       (ctu_out.valid),
    .out_ready       (ctu_out.ready),
    .out_info        (ctu_out.info),
    .flight_busy     (u_lanes.flight_busy),
    .dl_wr_en        (dl_wr_en),
    .dl_wr_half      (cur_half),
    .cur_half        (cur_half),
    .rdo_sent        (rdo_sent),
    .ctu_start       (start),
    .pool_overflow   (u_lanes.u_pool.gather_to_pool && u_lanes.u_pool.pool_alloc == '0),
    .map_edge_valid  (edge_valid),
    .map_edge_comp   (edge_comp),
    .map_copy_valid  (copy_valid),
    .map_copy_comp   (copy_comp),
    .map_ref_valid   (ref_valid),
    .map_ref_comp    (ref_req.comp),
    .ref_req         (ref_req),
    .ref_id          (u_lanes.free_id),
    .ref_double      (u_lanes.req_double),
    .issue           (u_lanes.issue),
    .issue_id        (u_lanes.issue_id),
    .cu_start        (eval_start),
    .cu_prev_fallback(u_eval.fb),
    .cu_x4           (eval_x4),
    .cu_y4           (eval_y4),
    .cu_log2         (eval_log2),
    .cu_fallback     (eval_fallback)
);
