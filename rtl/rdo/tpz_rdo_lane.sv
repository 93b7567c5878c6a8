// One RDO lane: prediction, forward transform, quantization, reconstruction,
// SSE and rate of a transform block at 16 samples a cycle, with its scratch
// buffers and commit port. A chain job passes the block path at fixed latency,
// read out of each transposer ahead of background blocks, which fill the cycles
// it leaves and return later, so results leave in the order they finish. Loop
// jobs take their own 4x4 path and share only the ports and the cache read.
module tpz_rdo_lane
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit LaneIndex = 1'b0
) (
    input  logic                                clk,
    input  logic                                rst_n,
           tpz_cfg_if.unit                      cfg,
           tpz_job_if.sink                      job,
           tpz_result_if.source                 result,
           tpz_commit_if.sink                   commit,
           tpz_fs_wr_if.lane                    fs_wr,
    input  logic                [          1:0] half_ready,
    output cache_req_t                          cache_req,
    input  sample_t             [BeatElems-1:0] cache_data,
    output logic                [          1:0] region_busy,
    output loop_link_t                          loop_out,
    input  loop_link_t                          loop_in
);

  // Cache half and path of the offered job
  logic job_region;
  logic job_loop;

  assign job_region = job.job.ctu;
  assign job_loop   = job.job.loop;

  localparam int unsigned ShortDelay = 7;

  // Block path schedule
  ctx_t alloc_ctx;
  logic recon_done;
  ctx_t recon_ctx;
  logic block_offered;
  logic chain_go;
  logic block_ok;
  logic accept;
  logic pop;
  ctx_t pop_ctx;
  logic loop_take;
  logic loop_can_take;
  logic job_spliced;
  logic splice_ready;
  logic gen_room;
  logic [2:0] gen_log2_size;
  logic gen_start;
  logic gen_short;
  logic gen_start_ok;
  logic gen_short_ok;
  logic turn_want;
  logic turn_first;
  logic turn_odd;
  logic [2:0] turn_log2_size;
  logic [TurnAddrW:0] turn_space;
  logic turn_block_room;
  logic turn_chain;
  logic turn_chain_done;
  logic [2:0] turn_chain_log2_size;
  logic turn_wide;
  logic turn_go;
  logic unturn_want;
  logic unturn_odd;
  logic [2:0] unturn_log2_size;
  logic [TurnAddrW:0] unturn_space;
  logic unturn_block_room;
  logic unturn_chain;
  logic unturn_chain_done;
  logic [2:0] unturn_chain_log2_size;
  logic unturn_wide;
  logic unturn_go;
  logic unturn_reserve;
  logic keep_read;
  logic keep_read_chain;

  /* verilator lint_off UNUSEDSIGNAL */
  // Nothing after the second transposer needs room for a block
  logic unturn_first;
  /* verilator lint_on UNUSEDSIGNAL */

  tpz_rdo_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .offer_valid           (block_offered),
      .offer_chain           (job.job.chain),
      .offer_log2_size       (job.job.log2_size),
      .offer_buf             (job.job.scratch),
      .offer_comp            (job.job.comp),
      .take                  (accept),
      .offer_ok              (block_ok),
      .chain_go              (chain_go),
      .take_ctx              (alloc_ctx),
      .done                  (recon_done),
      .done_ctx              (recon_ctx),
      .pop                   (pop),
      .pop_ctx               (pop_ctx),
      .gen_room              (gen_room),
      .gen_log2_size         (gen_log2_size),
      .gen_start             (gen_start),
      .gen_short             (gen_short),
      .gen_start_ok          (gen_start_ok),
      .gen_short_ok          (gen_short_ok),
      .turn_want             (turn_want),
      .turn_first            (turn_first),
      .turn_odd              (turn_odd),
      .turn_log2_size        (turn_log2_size),
      .turn_space            (turn_space),
      .turn_block_room       (turn_block_room),
      .turn_chain            (turn_chain),
      .turn_chain_done       (turn_chain_done),
      .turn_chain_log2_size  (turn_chain_log2_size),
      .turn_wide             (turn_wide),
      .turn_go               (turn_go),
      .unturn_want           (unturn_want),
      .unturn_odd            (unturn_odd),
      .unturn_log2_size      (unturn_log2_size),
      .unturn_space          (unturn_space),
      .unturn_block_room     (unturn_block_room),
      .unturn_chain          (unturn_chain),
      .unturn_chain_done     (unturn_chain_done),
      .unturn_chain_log2_size(unturn_chain_log2_size),
      .unturn_wide           (unturn_wide),
      .unturn_go             (unturn_go),
      .unturn_reserve        (unturn_reserve),
      .keep_read             (keep_read),
      .keep_read_chain       (keep_read_chain)
  );

  // A block job that only waits for the schedule
  assign block_offered = job.valid && !job_loop && half_ready[job_region];
  assign job.ready = half_ready[job_region] && (job_loop ? loop_can_take
      : block_ok && (!job_spliced || splice_ready));
  assign accept = job.valid && job.ready && !job_loop;
  assign loop_take = job.valid && job.ready && job_loop;

  // Picture settings of the offered job
  logic job_bit_depth_10;
  logic job_table_bank;
  logic job_strong_smooth;
  logic signed [4:0] job_cb_offset;
  logic signed [4:0] job_cr_offset;

  assign job_bit_depth_10 = cfg.ring[job.job.tag].bit_depth_10;
  assign job_table_bank = cfg.ring[job.job.tag].bank;
  assign job_strong_smooth = cfg.ring[job.job.tag].strong_smooth;
  assign job_cb_offset = cfg.ring[job.job.tag].cb_qp_offset;
  assign job_cr_offset = cfg.ring[job.job.tag].cr_qp_offset;

  // Job context
  place_t place[CtxDepth];
  logic [JobIdW-1:0] job_id[CtxDepth];
  logic job_bank[CtxDepth];
  logic read_region[CtxDepth];
  quant_par_t quant_par[CtxDepth];
  dequant_par_t dequant_par[CtxDepth];
  logic [RateW-1:0] job_rate[CtxDepth];
  logic job_cbf[CtxDepth];

  always_ff @(posedge clk) begin
    if (accept) begin
      place[alloc_ctx] <= '{
          buf_sel: job.job.scratch,
          comp: job.job.comp,
          x4: job.job.x4,
          y4: job.job.y4
      };
      job_id[alloc_ctx] <= job.job.id;
      job_bank[alloc_ctx] <= job_table_bank;
      read_region[alloc_ctx] <= job_region;
    end
  end

  // Quantizer settings
  logic par_valid;
  ctx_t par_ctx;
  quant_par_t par_quant;
  dequant_par_t par_dequant;

  tpz_rdo_qp u_qp (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_in       (accept),
      .ctx_in         (alloc_ctx),
      .comp_in        (job.job.comp),
      .qp_in          (job.job.qp),
      .bit_depth_10_in(job_bit_depth_10),
      .cb_offset_in   (job_cb_offset),
      .cr_offset_in   (job_cr_offset),
      .log2_size_in   (job.job.log2_size),
      .valid_out      (par_valid),
      .ctx_out        (par_ctx),
      .quant_out      (par_quant),
      .dequant_out    (par_dequant)
  );

  always_ff @(posedge clk) begin
    if (par_valid) begin
      quant_par[par_ctx]   <= par_quant;
      dequant_par[par_ctx] <= par_dequant;
    end
  end

  // A 4x4 luma job on the block path may splice too. It is taken only once its
  // sources are reconstructed, because nothing waits after the accept.
  loop_link_t own_link;
  sample_t [LoopRefs-1:0] spliced_refs;
  logic [MaxRefs-1:0][SampleW-1:0] pred_refs;

  assign job_spliced = job.job.log2_size == 3'd2 && job.job.comp == CompY;
  assign loop_out = own_link;

  tpz_rdo_splice #(
      .LaneIndex(LaneIndex)
  ) u_splice (
      .refs_in      (job.job.refs[LoopRefs-1:0]),
      .avail        (job.job.avail),
      .splice       (job.job.splice),
      .bit_depth_10 (job_bit_depth_10),
      .own_link     (own_link),
      .other_link   (loop_in),
      .sources_ready(splice_ready),
      .refs_out     (spliced_refs)
  );

  always_comb begin
    pred_refs = job.job.refs;
    if (job_spliced) pred_refs[LoopRefs-1:0] = spliced_refs;
  end

  // Prediction and original samples
  beat_t pred_beat;
  sample_t [BeatElems-1:0] pred;
  sample_t [BeatElems-1:0] orig;
  cache_req_t block_cache_req;
  cache_req_t loop_cache_req;
  logic loop_hold;

  tpz_rdo_pred u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .accept          (accept),
      .chain_in        (job.job.chain),
      .refs_in         (pred_refs),
      .mode_in         (job.job.mode),
      .log2_size_in    (job.job.log2_size),
      .comp_in         (job.job.comp),
      .x4_in           (job.job.x4),
      .y4_in           (job.job.y4),
      .ctx_in          (alloc_ctx),
      .region_in       (job_region),
      .bit_depth_10_in (job_bit_depth_10),
      .strong_smooth_in(job_strong_smooth),
      .chain_go        (chain_go),
      .bg_hold         (loop_hold),
      .bg_start_ok     (gen_start_ok),
      .bg_short_ok     (gen_short_ok && !loop_hold),
      .bg_room         (gen_room),
      .bg_log2_size    (gen_log2_size),
      .bg_start        (gen_start),
      .short_issue     (gen_short),
      .cache_req       (block_cache_req),
      .cache_data      (cache_data),
      .beat_out        (pred_beat),
      .pred_out        (pred),
      .orig_out        (orig)
  );

  // Original cache reads in flight per region
  localparam int unsigned CountW = $clog2(CtxDepth + 1);

  logic [1:0][CountW-1:0] region_jobs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_jobs <= '0;
    end else begin
      for (int region = 0; region < 2; region++) begin
        region_jobs[region] <= region_jobs[region]
            + CountW'(accept && job_region == region[0])
            - CountW'(pred_beat.valid && pred_beat.last
                      && read_region[pred_beat.ctx] == region[0]);
      end
    end
  end

  // The loop path reads only in cycles the block path leaves free
  logic [1:0] loop_region_busy;

  assign cache_req   = block_cache_req.valid ? block_cache_req : loop_cache_req;
  assign region_busy = {region_jobs[1] != '0, region_jobs[0] != '0} | loop_region_busy;

  // Residual, and prediction with original kept until reconstruction
  coef_t [BeatElems-1:0] residual;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      residual[e] = coef_t'({1'b0, orig[e]}) - coef_t'({1'b0, pred[e]});
    end
  end

  // Forward transform, 4x4 blocks on the short path
  beat_t long_pred_beat;
  beat_t short_pred_beat;
  beat_t short_col_beat;
  coef_t [BeatElems-1:0] short_col_coef;
  /* verilator lint_off UNUSEDSIGNAL */
  // The prediction queue is read for the inverse side only
  beat_t short_fwd_next;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t row_beat;
  coef_t [BeatElems-1:0] row_coef;
  beat_t turn_beat;
  coef_t [BeatElems-1:0] turn_coef;
  beat_t col_beat;
  coef_t [BeatElems-1:0] col_coef;

  always_comb begin
    long_pred_beat = pred_beat;
    short_pred_beat = pred_beat;
    long_pred_beat.valid = pred_beat.valid && pred_beat.log2_size != 3'd2;
    short_pred_beat.valid = pred_beat.valid && pred_beat.log2_size == 3'd2;
  end

  tpz_rdo_short #(
      .Inverse(1'b0)
  ) u_short_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (short_pred_beat),
      .data_in  (residual),
      .beat_out (short_col_beat),
      .next_beat(short_fwd_next),
      .data_out (short_col_coef)
  );

  tpz_rdo_fwd #(
      .ColumnPass(1'b0)
  ) u_fwd_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (long_pred_beat),
      .data_in (residual),
      .beat_out(row_beat),
      .data_out(row_coef)
  );

  tpz_rdo_transpose #(
      .WriteRows (1'b1),
      .EarlyChain(1'b1)
  ) u_fwd_turn (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_in        (row_beat),
      .data_in        (row_coef),
      .bg_reserve     (gen_start && gen_log2_size != 3'd2),
      .bg_reserve_log2(gen_log2_size),
      .bg_go          (turn_go),
      .bg_want        (turn_want),
      .bg_first       (turn_first),
      .bg_odd         (turn_odd),
      .bg_log2_size   (turn_log2_size),
      .bg_space       (turn_space),
      .bg_block_room  (turn_block_room),
      .chain_issue    (turn_chain),
      .chain_done     (turn_chain_done),
      .chain_log2_size(turn_chain_log2_size),
      .wide_issue     (turn_wide),
      .beat_out       (turn_beat),
      .data_out       (turn_coef)
  );

  tpz_rdo_fwd #(
      .ColumnPass(1'b1)
  ) u_fwd_col (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (turn_beat),
      .data_in (turn_coef),
      .beat_out(col_beat),
      .data_out(col_coef)
  );

  // Quantization and rate. The schedule keeps 4x4 beats clear of column beats.
  beat_t coef_beat;
  coef_t [BeatElems-1:0] coef;
  beat_t level_beat;
  coef_t [BeatElems-1:0] levels;

  assign coef_beat = short_col_beat.valid ? short_col_beat : col_beat;
  assign coef = short_col_beat.valid ? short_col_coef : col_coef;

  tpz_rdo_quant u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (coef_beat),
      .par_in   (quant_par[coef_beat.ctx]),
      .coef_in  (coef),
      .beat_out (level_beat),
      .level_out(levels)
  );

  logic rate_done;
  ctx_t rate_ctx;
  logic [RateW-1:0] rate;
  logic cbf;

  tpz_rdo_rate u_rate (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (level_beat),
      .level_in(levels),
      .cost_in (cfg.tables[job_bank[level_beat.ctx]].cost),
      .luma_in (place[level_beat.ctx].comp == CompY),
      .done    (rate_done),
      .done_ctx(rate_ctx),
      .rate    (rate),
      .cbf     (cbf)
  );

  always_ff @(posedge clk) begin
    if (rate_done) begin
      job_rate[rate_ctx] <= rate;
      job_cbf[rate_ctx]  <= cbf;
    end
  end

  // Dequantization and inverse transform, 4x4 blocks on the short path
  beat_t deq_beat;
  beat_t long_deq_beat;
  beat_t short_deq_beat;
  beat_t short_row_beat;
  coef_t [BeatElems-1:0] short_row;
  beat_t long_row_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // The prediction store reads by the class of the next beat alone
  beat_t long_row_next;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t [BeatElems-1:0] long_row;
  coef_t [BeatElems-1:0] deq_coef;
  beat_t inv_col_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the row pass lines the prediction store up with its output
  beat_t inv_col_next;
  beat_t short_row_next;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t [BeatElems-1:0] inv_col;
  beat_t inv_turn_beat;
  coef_t [BeatElems-1:0] inv_turn;
  beat_t inv_row_beat;
  coef_t [BeatElems-1:0] inv_row;

  always_comb begin
    long_deq_beat = deq_beat;
    short_deq_beat = deq_beat;
    long_deq_beat.valid = deq_beat.valid && deq_beat.log2_size != 3'd2;
    short_deq_beat.valid = deq_beat.valid && deq_beat.log2_size == 3'd2;
  end

  tpz_rdo_dequant u_dequant (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (level_beat),
      .par_in  (dequant_par[level_beat.ctx]),
      .level_in(levels),
      .beat_out(deq_beat),
      .coef_out(deq_coef)
  );

  tpz_rdo_inv #(
      .ColumnPass(1'b1)
  ) u_inv_col (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (long_deq_beat),
      .data_in  (deq_coef),
      .beat_out (inv_col_beat),
      .next_beat(inv_col_next),
      .data_out (inv_col)
  );

  tpz_rdo_transpose #(
      .WriteRows (1'b0),
      .EarlyChain(1'b0)
  ) u_inv_turn (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_in        (inv_col_beat),
      .data_in        (inv_col),
      .bg_reserve     (unturn_reserve),
      .bg_reserve_log2(turn_log2_size),
      .bg_go          (unturn_go),
      .bg_want        (unturn_want),
      .bg_first       (unturn_first),
      .bg_odd         (unturn_odd),
      .bg_log2_size   (unturn_log2_size),
      .bg_space       (unturn_space),
      .bg_block_room  (unturn_block_room),
      .chain_issue    (unturn_chain),
      .chain_done     (unturn_chain_done),
      .chain_log2_size(unturn_chain_log2_size),
      .wide_issue     (unturn_wide),
      .beat_out       (inv_turn_beat),
      .data_out       (inv_turn)
  );

  tpz_rdo_inv #(
      .ColumnPass(1'b0)
  ) u_inv_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (inv_turn_beat),
      .data_in  (inv_turn),
      .beat_out (long_row_beat),
      .next_beat(long_row_next),
      .data_out (long_row)
  );

  tpz_rdo_short #(
      .Inverse(1'b1)
  ) u_short_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (short_deq_beat),
      .data_in  (deq_coef),
      .beat_out (short_row_beat),
      .next_beat(short_row_next),
      .data_out (short_row)
  );

  assign inv_row_beat = short_row_beat.valid ? short_row_beat : long_row_beat;
  assign inv_row = short_row_beat.valid ? short_row : long_row;

  // Prediction and original of each long beat, kept in issue order per class
  // until its residual comes back. A 4x4 beat goes down a delay line instead.
  logic pred_long;
  logic pred_chain;
  logic next_chain;
  logic [KeepAddrW-2:0] bg_write;
  logic [KeepAddrW-3:0] chain_write;
  logic [KeepAddrW-2:0] bg_read;
  logic [KeepAddrW-3:0] chain_read;
  sample_t [1:0][BeatElems-1:0] long_late;
  sample_t [ShortDelay-1:0][1:0][BeatElems-1:0] short_late;
  sample_t [1:0][BeatElems-1:0] pred_orig_late;

  assign pred_long = pred_beat.valid && pred_beat.log2_size != 3'd2;
  assign pred_chain = pred_beat.ctx[CtxW-1];
  assign next_chain = long_row_next.ctx[CtxW-1];
  assign keep_read = long_row_next.valid && !next_chain;
  assign keep_read_chain = long_row_next.valid && next_chain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg_write <= '0;
      chain_write <= '0;
      bg_read <= '0;
      chain_read <= '0;
    end else begin
      if (pred_long && !pred_chain) bg_write <= bg_write + 1'b1;
      if (pred_long && pred_chain) chain_write <= chain_write + 1'b1;
      if (keep_read) bg_read <= bg_read + 1'b1;
      if (keep_read_chain) chain_read <= chain_read + 1'b1;
    end
  end

  tpz_ram_1r1w #(
      .Depth(KeepBgBeats + KeepChainBeats),
      .Width(2 * BeatElems * SampleW)
  ) u_pred_keep (
      .clk    (clk),
      .wr_en  (pred_long),
      .wr_addr(pred_chain ? {2'b10, chain_write} : {1'b0, bg_write}),
      .wr_data({orig, pred}),
      .rd_en  (long_row_next.valid),
      .rd_addr(next_chain ? {2'b10, chain_read} : {1'b0, bg_read}),
      .rd_data(long_late)
  );

  always_ff @(posedge clk) begin
    short_late[0] <= {orig, pred};
    for (int stage = 1; stage < ShortDelay; stage++) short_late[stage] <= short_late[stage-1];
  end

  assign pred_orig_late = short_row_beat.valid ? short_late[ShortDelay-1] : long_late;

  // Reconstruction
  beat_t recon_beat;
  sample_t [BeatElems-1:0] recon;
  logic [SseW-1:0] sse;
  logic [31:0][SampleW-1:0] bottom;
  logic [31:0][SampleW-1:0] right;

  tpz_rdo_recon u_recon (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (inv_row_beat),
      .res_in   (inv_row),
      .pred_in  (pred_orig_late[0]),
      .orig_in  (pred_orig_late[1]),
      .beat_out (recon_beat),
      .recon_out(recon),
      .done     (recon_done),
      .done_ctx (recon_ctx),
      .sse      (sse),
      .bottom   (bottom),
      .right    (right)
  );

  // Loop path
  logic loop_valid;
  result_t loop_result;
  logic loop_pop;
  logic [LoopSlotW-1:0] commit_loop_slot;
  logic [BlkReconW-1:0] loop_recon;
  logic [BlkLevelW-1:0] loop_levels;

  tpz_rdo_loop #(
      .LaneIndex(LaneIndex)
  ) u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .take         (loop_take),
      .job          (job.job),
      .can_take     (loop_can_take),
      .half_ready   (half_ready),
      .hold         (loop_hold),
      .block_reading(block_cache_req.valid),
      .cache_req    (loop_cache_req),
      .cache_data   (cache_data),
      .region_busy  (loop_region_busy),
      .loop_out     (own_link),
      .loop_in      (loop_in),
      .result_valid (loop_valid),
      .result       (loop_result),
      .result_pop   (loop_pop),
      .store_slot   (commit_loop_slot),
      .store_recon  (loop_recon),
      .store_levels (loop_levels)
  );

  // Scratch buffers and commits
  tpz_rdo_scratch u_scratch (
      .clk        (clk),
      .rst_n      (rst_n),
      .level_beat (level_beat),
      .level_place(place[level_beat.ctx]),
      .level_in   (levels),
      .recon_beat (recon_beat),
      .recon_place(place[recon_beat.ctx]),
      .recon_in   (recon),
      .commit     (commit),
      .fs_wr      (fs_wr),
      .loop_slot  (commit_loop_slot),
      .loop_recon (loop_recon),
      .loop_levels(loop_levels)
  );

  // Results
  result_t finished;

  assign finished = '{
          id: job_id[recon_ctx],
          sse: sse,
          rate: job_rate[recon_ctx],
          cbf: job_cbf[recon_ctx],
          bottom: bottom,
          right: right
      };

  tpz_rdo_results u_results (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (recon_done),
      .done_ctx   (recon_ctx),
      .finished   (finished),
      .loop_valid (loop_valid),
      .loop_result(loop_result),
      .loop_pop   (loop_pop),
      .pop        (pop),
      .pop_ctx    (pop_ctx),
      .result     (result)
  );

endmodule
