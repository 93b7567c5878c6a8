// One RDO lane: prediction, forward transform, quantization, reconstruction,
// SSE and rate of a transform block at 16 samples a cycle. Every stage has a
// fixed latency, so a job never stalls once accepted. We space accepts by the
// job's beat count and hold them back when no result slot is free, which is the
// only back-pressure the result port has on the pipeline.
module tpz_rdo_lane
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           tpz_cfg_if.unit                           cfg,
           tpz_job_if.sink                           job,
           tpz_result_if.source                      result,
           tpz_fs_wr_if.lane                         fs_wr,
    input  logic                [          1:0]      buffer_valid,
    input  logic                [          1:0][1:0] buffer_quadrant,
    input  logic                                     chroma_valid,
    output cache_req_t                               cache_req,
    input  sample_t             [BeatElems-1:0]      cache_data,
    output logic                                     pending_luma,
    output logic                [          1:0]      pending_quadrant,
    output logic                [          1:0]      luma_reading,
    output logic                                     reads_idle
);

  localparam int unsigned PredDelay = FwdLatency + TransposeLatency + FwdLatency + QuantLatency
      + DequantLatency + InvLatency + TransposeLatency + InvLatency;
  localparam int unsigned LevelDelay = DequantLatency + InvLatency + TransposeLatency
      + InvLatency + 1 - TransposeLatency;
  localparam int unsigned CountW = $clog2(CtxDepth + 1);

  // Cache hit of the offered job
  logic [1:0] job_quadrant;
  logic job_luma;
  logic job_hit;

  always_comb begin
    job_luma = job.job.comp == CompY;
    job_quadrant = {job.job.y4[3], job.job.x4[3]};
    if (job_luma) begin
      job_hit = buffer_valid[job_quadrant[0]] && buffer_quadrant[job_quadrant[0]] == job_quadrant;
    end else begin
      job_hit = chroma_valid;
    end
  end

  assign pending_luma = job.valid && job_luma;
  assign pending_quadrant = job_quadrant;

  // Accept spacing and context allocation
  logic [BeatIdxW-1:0] gap;
  ctx_t alloc_ctx;
  ctx_t head_ctx;
  logic [CountW-1:0] ctx_count;
  logic accept;
  logic pop;

  assign accept = job.valid && job.ready;
  assign job.ready = job_hit && gap == '0 && ctx_count < CountW'(CtxDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap <= '0;
      alloc_ctx <= '0;
      ctx_count <= '0;
    end else begin
      if (accept) gap <= (job.job.log2_size == 3'd4) ? BeatIdxW'(15) : BeatIdxW'(3);
      else if (gap != '0) gap <= gap - BeatIdxW'(1);
      if (accept) alloc_ctx <= alloc_ctx + ctx_t'(1);
      ctx_count <= ctx_count + CountW'(accept) - CountW'(pop);
    end
  end

  // Reads in flight, per luma buffer and for chroma
  logic read_done;
  logic read_done_chroma;
  logic read_done_region;
  logic [2:0][2:0] reads;

  logic [2:0] read_start;
  logic [2:0] read_end;

  always_comb begin
    for (int region = 0; region < 3; region++) begin
      read_start[region] = accept && (job_luma ? region == int'(job_quadrant[0]) : region == 2);
      read_end[region] = read_done
          && (read_done_chroma ? region == 2 : region == int'(read_done_region));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
    end else begin
      for (int region = 0; region < 3; region++) begin
        reads[region] <= reads[region] + 3'(read_start[region]) - 3'(read_end[region]);
      end
    end
  end

  assign luma_reading = {reads[1] != '0, reads[0] != '0};
  assign reads_idle   = reads == '0;

  // Picture settings of the offered job
  logic job_bit_depth_10;
  logic job_table_bank;
  logic signed [4:0] job_cb_offset;
  logic signed [4:0] job_cr_offset;

  assign job_bit_depth_10 = cfg.ring[job.job.tag].bit_depth_10;
  assign job_table_bank = cfg.ring[job.job.tag].bank;
  assign job_cb_offset = cfg.ring[job.job.tag].cb_qp_offset;
  assign job_cr_offset = cfg.ring[job.job.tag].cr_qp_offset;

  // Job context
  place_t place[CtxDepth];
  logic [7:0] job_id[CtxDepth];
  logic job_bank[CtxDepth];
  quant_par_t quant_par[CtxDepth];
  dequant_par_t dequant_par[CtxDepth];
  logic [RateW-1:0] job_rate[CtxDepth];
  logic job_cbf[CtxDepth];

  always_ff @(posedge clk) begin
    if (accept) begin
      place[alloc_ctx] <= '{
          write_fs: job.job.write_fs,
          fs_half: job.job.fs_half,
          comp: job.job.comp,
          x4: job.job.x4,
          y4: job.job.y4
      };
      job_id[alloc_ctx] <= job.job.id;
      job_bank[alloc_ctx] <= job_table_bank;
    end
  end

  // Quantizer settings: Qp' from QpY, chroma mapping and bit depth
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic chroma;
    logic bit_depth_10;
    logic [2:0] log2_size;
  } par_stage_t;

  par_stage_t par_stage_q[4];
  logic signed [6:0] qp_sum_q;
  logic signed [6:0] qpi_q;
  logic [5:0] qp_prime_q;
  logic [3:0] per_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 4; stage++) par_stage_q[stage].valid <= 1'b0;
    end else begin
      par_stage_q[0].valid <= accept;
      for (int stage = 1; stage < 4; stage++) begin
        par_stage_q[stage].valid <= par_stage_q[stage-1].valid;
      end
    end
    par_stage_q[0].ctx <= alloc_ctx;
    par_stage_q[0].chroma <= !job_luma;
    par_stage_q[0].bit_depth_10 <= job_bit_depth_10;
    par_stage_q[0].log2_size <= job.job.log2_size;
    for (int stage = 1; stage < 4; stage++) begin
      par_stage_q[stage].ctx <= par_stage_q[stage-1].ctx;
      par_stage_q[stage].chroma <= par_stage_q[stage-1].chroma;
      par_stage_q[stage].bit_depth_10 <= par_stage_q[stage-1].bit_depth_10;
      par_stage_q[stage].log2_size <= par_stage_q[stage-1].log2_size;
    end
  end

  logic signed [6:0] chroma_offset;
  logic signed [6:0] qpi_low;
  logic signed [6:0] qp_mapped;

  always_comb begin
    chroma_offset = (job.job.comp == CompCr) ? 7'(job_cr_offset) : 7'(job_cb_offset);
    qpi_low = par_stage_q[0].bit_depth_10 ? -7'sd12 : 7'sd0;
    qp_mapped = par_stage_q[1].chroma ? chroma_qp(qpi_q) : qpi_q;
  end

  always_ff @(posedge clk) begin
    qp_sum_q <= signed'({1'b0, job.job.qp}) + (job_luma ? 7'sd0 : chroma_offset);

    if (qp_sum_q < qpi_low) qpi_q <= qpi_low;
    else if (qp_sum_q > 7'sd57) qpi_q <= 7'sd57;
    else qpi_q <= qp_sum_q;

    qp_prime_q <= 6'(qp_mapped + (par_stage_q[1].bit_depth_10 ? 7'sd12 : 7'sd0));

    per_q <= qp_per(qp_prime_q);
  end

  logic [5:0] qp_prime_d_q;
  logic [2:0] rem;
  logic [4:0] qbits_base;

  always_comb begin
    rem = qp_rem(qp_prime_d_q, per_q);
    qbits_base = par_stage_q[3].bit_depth_10 ? 5'd19 : 5'd21;
  end

  always_ff @(posedge clk) begin
    qp_prime_d_q <= qp_prime_q;
    if (par_stage_q[3].valid) begin
      quant_par[par_stage_q[3].ctx] <= '{
          scale: quant_scale(rem),
          qbits: qbits_base - 5'(par_stage_q[3].log2_size) + 5'(per_q)
      };
      dequant_par[par_stage_q[3].ctx] <= '{
          scale: {dequant_scale(rem), 4'b0},
          per: per_q,
          bdshift: 4'(par_stage_q[3].log2_size) + (par_stage_q[3].bit_depth_10 ? 4'd5 : 4'd3)
      };
    end
  end

  // Prediction and original samples
  beat_t pred_beat;
  sample_t [BeatElems-1:0] pred;

  tpz_rdo_pred u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .accept          (accept),
      .refs_in         (job.job.refs),
      .mode_in         (job.job.mode),
      .log2_size_in    (job.job.log2_size),
      .comp_in         (job.job.comp),
      .x4_in           (job.job.x4),
      .y4_in           (job.job.y4),
      .ctx_in          (alloc_ctx),
      .bit_depth_10_in (job_bit_depth_10),
      .cache_req       (cache_req),
      .read_done       (read_done),
      .read_done_chroma(read_done_chroma),
      .read_done_region(read_done_region),
      .beat_out        (pred_beat),
      .pred_out        (pred)
  );

  // Residual
  beat_t res_beat;
  coef_t [BeatElems-1:0] residual;
  sample_t [1:0][BeatElems-1:0] pred_orig;

  always_ff @(posedge clk) begin
    if (!rst_n) res_beat <= '0;
    else res_beat <= pred_beat;
    for (int e = 0; e < BeatElems; e++) begin
      residual[e] <= coef_t'({1'b0, cache_data[e]}) - coef_t'({1'b0, pred[e]});
    end
    pred_orig <= {cache_data, pred};
  end

  // Forward transform
  beat_t row_beat;
  coef_t [BeatElems-1:0] row_coef;
  beat_t turn_beat;
  coef_t [BeatElems-1:0] turn_coef;
  beat_t col_beat;
  coef_t [BeatElems-1:0] col_coef;

  tpz_rdo_fwd #(
      .ColumnPass(1'b0)
  ) u_fwd_row (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (res_beat),
      .data_in (residual),
      .beat_out(row_beat),
      .data_out(row_coef)
  );

  tpz_rdo_transpose #(
      .ElemW(CoefW)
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

  // Quantization and rate
  beat_t level_beat;
  coef_t [BeatElems-1:0] levels;

  tpz_rdo_quant u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (col_beat),
      .par_in   (quant_par[col_beat.ctx]),
      .coef_in  (col_coef),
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

  // Levels in raster order for the final store
  coef_t [BeatElems-1:0] level_rows;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fixed delay already lines these rows up with the reconstruction
  beat_t level_row_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t [BeatElems-1:0] level_rows_late;

  tpz_rdo_transpose #(
      .ElemW(CoefW)
  ) u_level_turn (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (level_beat),
      .data_in (levels),
      .beat_out(level_row_beat),
      .data_out(level_rows)
  );

  tpz_rdo_delay #(
      .Width(BeatElems * CoefW),
      .Delay(LevelDelay)
  ) u_level_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (level_rows),
      .data_out(level_rows_late)
  );

  // Dequantization and inverse transform
  beat_t deq_beat;
  coef_t [BeatElems-1:0] deq_coef;
  beat_t inv_col_beat;
  coef_t [BeatElems-1:0] inv_col;
  beat_t inv_turn_beat;
  coef_t [BeatElems-1:0] inv_turn;
  beat_t inv_row_beat;
  coef_t [BeatElems-1:0] inv_row;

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
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (deq_beat),
      .data_in (deq_coef),
      .beat_out(inv_col_beat),
      .data_out(inv_col)
  );

  tpz_rdo_transpose #(
      .ElemW(CoefW)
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
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (inv_turn_beat),
      .data_in (inv_turn),
      .beat_out(inv_row_beat),
      .data_out(inv_row)
  );

  // Reconstruction
  sample_t [1:0][BeatElems-1:0] pred_orig_late;

  tpz_rdo_delay #(
      .Width(2 * BeatElems * SampleW),
      .Delay(PredDelay)
  ) u_pred_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (pred_orig),
      .data_out(pred_orig_late)
  );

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

  tpz_rdo_fs_write u_fs_write (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (recon_beat),
      .place_in(place[recon_beat.ctx]),
      .recon_in(recon),
      .level_in(level_rows_late),
      .fs_wr   (fs_wr)
  );

  // Results, kept by context and handed out in context order
  result_t finished;
  logic [CtxDepth-1:0] finished_valid;
  logic fetch;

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
      .wr_en  (recon_done),
      .wr_addr(recon_ctx),
      .wr_data(finished),
      .rd_en  (fetch),
      .rd_addr(head_ctx),
      .rd_data(result.result)
  );

  assign fetch = finished_valid[head_ctx] && !result.valid;
  assign pop   = result.valid && result.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_valid <= '0;
      result.valid <= 1'b0;
      head_ctx <= '0;
    end else begin
      if (recon_done) finished_valid[recon_ctx] <= 1'b1;
      if (fetch) begin
        result.valid <= 1'b1;
      end else if (pop) begin
        result.valid <= 1'b0;
        finished_valid[head_ctx] <= 1'b0;
        head_ctx <= head_ctx + ctx_t'(1);
      end
    end
  end

endmodule
