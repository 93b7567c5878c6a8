// Checker binding for tpz_rdo
bind tpz_rdo tpz_rdo_chk #(
    .CtxDepth(tpz_rdo_pkg::CtxDepth)
) u_rdo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctu_valid    (ctu_in.valid),
    .ctu_ready    (ctu_in.ready),
    .ctu_desc     (ctu_in.desc),
    .src_en       (src_rd.en),
    .src_slot     (src_rd.slot),
    .src_addr     (src_rd.addr),
    .release_valid(slot_free.release_valid),
    .release_slot (slot_free.release_slot),
    .job_valid    ({job1.valid, job0.valid}),
    .job_ready    ({job1.ready, job0.ready}),
    .job          ({job1.job, job0.job}),
    .result_valid ({result1.valid, result0.valid}),
    .result_ready ({result1.ready, result0.ready}),
    .result       ({result1.result, result0.result}),
    .fs_en        ({fs_wr1.en, fs_wr0.en})
);
