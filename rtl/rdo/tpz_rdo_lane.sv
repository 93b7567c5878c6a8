// One RDO lane: prediction, forward transform, quantization, reconstruction,
// SSE and rate of a transform block at 16 samples a cycle, with its scratch
// buffers and commit port. Every stage has a fixed latency for a block size, so
// a job never stalls once accepted. We space accepts so that the beats of two
// jobs never meet in any stage, which lets jobs of every size follow each other.
// Loop jobs take their own 4x4 path beside it and share only the job port, the
// cache read, the result port and the commit port.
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

  localparam int unsigned CountW = $clog2(CtxDepth + 1);
  localparam int unsigned TailW = 8;
  localparam int unsigned FifoDepth = 256;
  localparam int unsigned FifoAddrW = 8;

  // Accept spacing. A job of n beats taken at s lets the next one start at
  // s + n, and a job of n' beats only once s' + 2n' + E' >= s + 3n + E, where E
  // is the extra latency of a 32x32 block or the (negative) gain of the 4x4 short
  // path. Beats of the two then stay apart in every stage, including the second
  // transposer where a small block would otherwise catch up with a large one.
  // The spans carry an offset of LaneShortGain - 2 so that they stay unsigned.
  logic [BeatIdxW-1:0] spacing;
  logic [TailW-1:0] tail;
  logic [TailW-1:0] job_span;
  logic [TailW-1:0] job_tail;
  logic [BeatIdxW:0] job_beats;
  ctx_t alloc_ctx;
  logic [CountW-1:0] ctx_count;
  logic accept;
  logic pop;
  logic loop_take;
  logic loop_can_take;
  logic job_spliced;
  logic splice_ready;

  always_comb begin
    job_beats = block_beats(job.job.log2_size);
    case (job.job.log2_size)
      3'd2: job_span = '0;
      3'd5: job_span = {job_beats, 1'b0} + TailW'(LaneWideExtra + LaneShortGain - 2);
      default: job_span = {job_beats, 1'b0} + TailW'(LaneShortGain - 2);
    endcase
    job_tail = TailW'(job_beats) + job_span - TailW'(1);
  end

  assign job.ready = half_ready[job_region] && (job_loop ? loop_can_take
      : spacing == '0 && tail <= job_span && ctx_count < CountW'(CtxDepth)
        && (!job_spliced || splice_ready));
  assign accept = job.valid && job.ready && !job_loop;
  assign loop_take = job.valid && job.ready && job_loop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing <= '0;
      tail <= '0;
      alloc_ctx <= '0;
      ctx_count <= '0;
    end else begin
      if (accept) spacing <= BeatIdxW'(job_beats - 7'd1);
      else if (spacing != '0) spacing <= spacing - BeatIdxW'(1);
      if (accept) tail <= job_tail;
      else if (tail != '0) tail <= tail - TailW'(1);
      if (accept) alloc_ctx <= alloc_ctx + ctx_t'(1);
      ctx_count <= ctx_count + CountW'(accept) - CountW'(pop);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Chain jobs are not yet moved ahead of background blocks, the lane keeps issue order
  logic job_chain;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_chain = job.job.chain;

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

  tpz_rdo_pred u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .accept          (accept),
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
      .cache_req       (block_cache_req),
      .cache_data      (cache_data),
      .beat_out        (pred_beat),
      .pred_out        (pred),
      .orig_out        (orig)
  );

  // Original cache reads in flight per region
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
  logic  [FifoAddrW-1:0] fifo_write;
  logic  [FifoAddrW-1:0] fifo_read;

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
  logic short_fwd_next;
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
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_in   (short_pred_beat),
      .data_in   (residual),
      .beat_out  (short_col_beat),
      .next_valid(short_fwd_next),
      .data_out  (short_col_coef)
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
      .WriteRows(1'b1)
  ) u_fwd_turn (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (row_beat),
      .data_in (row_coef),
      .beat_out(turn_beat),
      .data_out(turn_coef)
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

  // Quantization and rate. The spacing rule keeps the two paths from meeting.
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
  logic short_row_next;
  coef_t [BeatElems-1:0] short_row;
  beat_t long_row_beat;
  logic long_row_next;
  coef_t [BeatElems-1:0] long_row;
  coef_t [BeatElems-1:0] deq_coef;
  beat_t inv_col_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the row pass lines the prediction queue up with its output
  logic inv_col_next;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t [BeatElems-1:0] inv_col;
  beat_t inv_turn_beat;
  coef_t [BeatElems-1:0] inv_turn;
  beat_t inv_row_beat;
  logic inv_row_next;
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
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_in   (long_deq_beat),
      .data_in   (deq_coef),
      .beat_out  (inv_col_beat),
      .next_valid(inv_col_next),
      .data_out  (inv_col)
  );

  tpz_rdo_transpose #(
      .WriteRows(1'b0)
  ) u_inv_turn (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (inv_col_beat),
      .data_in (inv_col),
      .beat_out(inv_turn_beat),
      .data_out(inv_turn)
  );

  tpz_rdo_inv #(
      .ColumnPass(1'b0)
  ) u_inv_row (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_in   (inv_turn_beat),
      .data_in   (inv_turn),
      .beat_out  (long_row_beat),
      .next_valid(long_row_next),
      .data_out  (long_row)
  );

  tpz_rdo_short #(
      .Inverse(1'b1)
  ) u_short_inv (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_in   (short_deq_beat),
      .data_in   (deq_coef),
      .beat_out  (short_row_beat),
      .next_valid(short_row_next),
      .data_out  (short_row)
  );

  assign inv_row_beat = short_row_beat.valid ? short_row_beat : long_row_beat;
  assign inv_row_next = short_row_next || long_row_next;
  assign inv_row = short_row_beat.valid ? short_row : long_row;

  // Prediction and original of each beat, in beat order
  sample_t [1:0][BeatElems-1:0] pred_orig_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write <= '0;
      fifo_read  <= '0;
    end else begin
      if (pred_beat.valid) fifo_write <= fifo_write + FifoAddrW'(1);
      if (inv_row_next) fifo_read <= fifo_read + FifoAddrW'(1);
    end
  end

  tpz_ram_1r1w #(
      .Depth(FifoDepth),
      .Width(2 * BeatElems * SampleW)
  ) u_pred_fifo (
      .clk    (clk),
      .wr_en  (pred_beat.valid),
      .wr_addr(fifo_write),
      .wr_data({orig, pred}),
      .rd_en  (inv_row_next),
      .rd_addr(fifo_read),
      .rd_data(pred_orig_late)
  );

  // Reconstruction
  beat_t recon_beat;
  sample_t [BeatElems-1:0] recon;
  logic recon_done;
  ctx_t recon_ctx;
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

  // Results, kept by context and handed out in context order. A result that finds
  // the port free goes out in the cycle it is finished and is held in direct_q if
  // the port stalls. Otherwise it waits in the queue, whose next entry is read
  // while the current one is taken, so the port can move one a cycle.
  result_t finished;
  result_t queued;
  result_t direct_q;
  logic direct_sel;
  logic held;
  logic [CtxDepth-1:0] finished_valid;
  ctx_t fetch_ctx;
  logic fetch;
  logic pass;
  logic direct;
  logic block_valid;
  result_t block_result;

  assign finished = '{
          id: job_id[recon_ctx],
          sse: sse,
          rate: job_rate[recon_ctx],
          cbf: job_cbf[recon_ctx],
          bottom: bottom,
          right: right
      };

  tpz_ram_1r1w #(
      .Depth(CtxDepth),
      .Width($bits(result_t))
  ) u_results (
      .clk    (clk),
      .wr_en  (recon_done && !pass && !direct),
      .wr_addr(recon_ctx),
      .wr_data(finished),
      .rd_en  (fetch),
      .rd_addr(fetch_ctx),
      .rd_data(queued)
  );

  assign pass = recon_done && recon_ctx == fetch_ctx && !finished_valid[fetch_ctx] && !held;
  assign fetch = finished_valid[fetch_ctx] && (!held || pop);
  assign direct = recon_done && recon_ctx == fetch_ctx && !finished_valid[fetch_ctx] && held && pop;
  assign block_valid = held || pass;
  assign block_result = pass ? finished : direct_sel ? direct_q : queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_valid <= '0;
      held <= 1'b0;
      fetch_ctx <= '0;
      direct_sel <= 1'b0;
    end else begin
      if (recon_done && !pass && !direct) finished_valid[recon_ctx] <= 1'b1;
      if (fetch) begin
        finished_valid[fetch_ctx] <= 1'b0;
        direct_sel <= 1'b0;
      end else if (direct || pass) begin
        direct_sel <= 1'b1;
      end
      if (fetch || direct || pass) fetch_ctx <= fetch_ctx + ctx_t'(1);
      held <= fetch || direct || (pass && !pop) || (held && !pop);
    end
  end

  always_ff @(posedge clk) begin
    if (direct || pass) direct_q <= finished;
  end

  // Result port, the block path first. A result that is not taken keeps the
  // port until it is, so the payload holds.
  logic locked;
  logic locked_loop;
  logic show_loop;

  assign show_loop = locked ? locked_loop : !block_valid && loop_valid;
  assign result.valid = show_loop ? loop_valid : block_valid;
  assign result.result = show_loop ? loop_result : block_result;
  assign pop = result.valid && result.ready && !show_loop;
  assign loop_pop = result.valid && result.ready && show_loop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      locked_loop <= 1'b0;
    end else begin
      locked <= result.valid && !result.ready;
      locked_loop <= show_loop;
    end
  end

endmodule
