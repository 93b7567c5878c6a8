// The lane's 4x4 loop path. Loop jobs wait in a two-entry queue, a chain job
// ahead of the others, until their original is in the loop's own store and
// every reconstruction they splice from is written. They then run through their
// own predictor, transform, quantizer, rate and reconstruction in a fixed nine
// cycles and write their levels and samples into a slot of the loop store. A
// reconstruction is shown to both lanes in the cycle it is formed, so the next
// job starts its prediction the same cycle and has its first beat nine cycles
// after the first beat of the job it splices from.
module tpz_rdo_loop
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit LaneIndex = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
           tpz_cfg_if.unit                 cfg,
    input  logic                           take,
    /* verilator lint_off UNUSEDSIGNAL */
    // Size and scratch fields mean nothing to a loop job
    input  job_t                           job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           can_take,
    input  logic           [          1:0] half_ready,
    output logic                           hold,
    input  logic                           block_reading,
    output cache_req_t                     cache_req,
    input  sample_t        [BeatElems-1:0] cache_data,
    output logic           [          1:0] region_busy,
    output loop_link_t                     loop_out,
    input  loop_link_t                     loop_in,
    output logic                           result_valid,
    output result_t                        result,
    input  logic                           result_pop,
    input  logic           [LoopSlotW-1:0] store_slot,
    output logic           [BlkReconW-1:0] store_recon,
    output logic           [BlkLevelW-1:0] store_levels
);

  localparam int unsigned CountW = $clog2(LoopCtxDepth + 1);
  localparam int unsigned DelayStages = 7;

  typedef struct packed {
    logic valid;
    logic [1:0] age;
    logic chain;
    logic [LoopSlotW-1:0] slot;
    logic orig_entry;
    logic [LoopOrigWordW-1:0] orig_word;
    logic [LoopCtxW-1:0] ctx;
    logic luma;
    logic bit_depth_10;
    logic region;
    mode_t mode;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [LoopUnits-1:0] avail;
    splice_t [LoopUnits-1:0] splice;
    sample_t [LoopRefs-1:0] refs;
  } entry_t;

  // Loop contexts, taken to returned
  logic [LoopCtxW-1:0] alloc_ctx;
  logic [CountW-1:0] ctx_count;

  // Job settings by context
  logic [JobIdW-1:0] job_id[LoopCtxDepth];
  logic job_bank[LoopCtxDepth];
  logic job_luma[LoopCtxDepth];
  logic [LoopSlotW-1:0] job_slot[LoopCtxDepth];
  quant_par_t quant_par[LoopCtxDepth];
  dequant_par_t dequant_par[LoopCtxDepth];
  logic [RateW-1:0] job_rate[LoopCtxDepth];
  logic job_cbf[LoopCtxDepth];

  always_ff @(posedge clk) begin
    if (take) begin
      job_id[alloc_ctx]   <= job.id;
      job_bank[alloc_ctx] <= cfg.ring[job.tag].bank;
      job_luma[alloc_ctx] <= job.comp == CompY;
      job_slot[alloc_ctx] <= job.loop_slot;
    end
  end

  // Loop contexts fill only the low bits of a beat's context field
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t par_ctx;
  ctx_t rate_ctx;
  ctx_t recon_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic par_valid;
  quant_par_t par_quant;
  dequant_par_t par_dequant;

  tpz_rdo_qp u_qp (
      .clk            (clk),
      .rst_n          (rst_n),
      .valid_in       (take),
      .ctx_in         (ctx_t'(alloc_ctx)),
      .comp_in        (job.comp),
      .qp_in          (job.qp),
      .bit_depth_10_in(cfg.ring[job.tag].bit_depth_10),
      .cb_offset_in   (cfg.ring[job.tag].cb_qp_offset),
      .cr_offset_in   (cfg.ring[job.tag].cr_qp_offset),
      .log2_size_in   (3'd2),
      .valid_out      (par_valid),
      .ctx_out        (par_ctx),
      .quant_out      (par_quant),
      .dequant_out    (par_dequant)
  );

  always_ff @(posedge clk) begin
    if (par_valid) begin
      quant_par[LoopCtxW'(par_ctx)]   <= par_quant;
      dequant_par[LoopCtxW'(par_ctx)] <= par_dequant;
    end
  end

  // Job queue. Only the head starts, once it is two cycles old, so the first
  // beat never comes earlier than on the block path. A chain job is put ahead
  // of a waiting job that is not, unless it splices from it or shares its slot.
  entry_t [1:0] queue;
  entry_t incoming;
  logic start;
  logic sources_ready;
  logic orig_ready;
  logic take_entry;
  logic [LoopOrigWordW-1:0] take_word;
  logic [1:0] need_entry;
  logic [1:0][LoopOrigWordW-1:0] need_word;
  sample_t [BeatElems-1:0] head_orig;

  assign can_take = !queue[1].valid && ctx_count < CountW'(LoopCtxDepth);
  assign start = queue[0].valid && queue[0].age != '0 && sources_ready && orig_ready;

  always_comb begin
    incoming = '0;
    incoming.valid = 1'b1;
    incoming.chain = job.chain;
    incoming.slot = job.loop_slot;
    incoming.orig_entry = take_entry;
    incoming.orig_word = take_word;
    incoming.ctx = alloc_ctx;
    incoming.luma = job.comp == CompY;
    incoming.bit_depth_10 = cfg.ring[job.tag].bit_depth_10;
    incoming.region = job.ctu;
    incoming.mode = job.mode;
    incoming.comp = job.comp;
    incoming.x4 = job.x4;
    incoming.y4 = job.y4;
    incoming.avail = job.comp == CompY ? job.avail : '1;
    incoming.splice = job.splice;
    for (int u = 0; u < LoopUnits; u++) begin
      if (job.comp != CompY) incoming.splice[u].take = 1'b0;
    end
    incoming.refs = job.refs[LoopRefs-1:0];
  end

  logic wait_index;
  logic jump;

  always_comb begin
    wait_index = start;
    jump = queue[wait_index].valid && !queue[wait_index].chain && job.chain
        && queue[wait_index].slot != job.loop_slot;
    for (int u = 0; u < LoopUnits; u++) begin
      if (incoming.splice[u].take && incoming.splice[u].lane == LaneIndex
          && incoming.splice[u].slot == queue[wait_index].slot) begin
        jump = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_t [1:0] moved;
    moved = queue;
    for (int k = 0; k < 2; k++) begin
      if (queue[k].age != 2'd3) moved[k].age = queue[k].age + 2'd1;
    end
    if (start) begin
      moved[0] = moved[1];
      moved[1].valid = 1'b0;
    end
    if (take) begin
      if (!moved[0].valid) begin
        moved[0] = incoming;
      end else if (jump) begin
        moved[1] = moved[0];
        moved[0] = incoming;
      end else begin
        moved[1] = incoming;
      end
    end
    queue <= moved;
    if (!rst_n) begin
      queue[0].valid <= 1'b0;
      queue[1].valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ctx <= '0;
      ctx_count <= '0;
    end else begin
      if (take) alloc_ctx <= alloc_ctx + LoopCtxW'(1);
      ctx_count <= ctx_count + CountW'(take) - CountW'(result_pop);
    end
  end

  // Original store of the loop path
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      need_entry[k] = queue[k].orig_entry;
      need_word[k]  = queue[k].orig_word;
    end
  end

  tpz_rdo_loop_orig u_orig (
      .clk          (clk),
      .rst_n        (rst_n),
      .half_ready   (half_ready),
      .take         (take),
      .take_region  (job.ctu),
      .take_comp    (job.comp),
      .take_x4      (job.x4),
      .take_y4      (job.y4),
      .take_entry   (take_entry),
      .take_word    (take_word),
      .need_valid   ({queue[1].valid, queue[0].valid}),
      .need_entry   (need_entry),
      .need_word    (need_word),
      .hold         (hold),
      .block_reading(block_reading),
      .cache_req    (cache_req),
      .cache_data   (cache_data),
      .region_busy  (region_busy),
      .head_ready   (orig_ready),
      .head_orig    (head_orig)
  );

  // Splicing and substitution of the head job
  loop_link_t own_link;
  sample_t [LoopRefs-1:0] refs;

  tpz_rdo_splice #(
      .LaneIndex(LaneIndex)
  ) u_splice (
      .refs_in      (queue[0].refs),
      .avail        (queue[0].avail),
      .splice       (queue[0].splice),
      .bit_depth_10 (queue[0].bit_depth_10),
      .own_link     (own_link),
      .other_link   (loop_in),
      .sources_ready(sources_ready),
      .refs_out     (refs)
  );

  // Prediction
  beat_t pred_beat;
  sample_t [BeatElems-1:0] pred;
  sample_t [BeatElems-1:0] orig;

  tpz_rdo_pred4 u_pred (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .ctx_in         (ctx_t'(queue[0].ctx)),
      .mode_in        (queue[0].mode),
      .luma_in        (queue[0].luma),
      .bit_depth_10_in(queue[0].bit_depth_10),
      .refs_in        (refs),
      .orig_in        (head_orig),
      .beat_out       (pred_beat),
      .pred_out       (pred),
      .orig_out       (orig)
  );

  // Residual and forward transform
  coef_t [BeatElems-1:0] residual;
  beat_t coef_beat;
  coef_t [BeatElems-1:0] coef;
  /* verilator lint_off UNUSEDSIGNAL */
  // The delay line keeps the prediction instead
  beat_t fwd_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      residual[e] = coef_t'({1'b0, orig[e]}) - coef_t'({1'b0, pred[e]});
    end
  end

  tpz_rdo_short #(
      .Inverse(1'b0)
  ) u_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (pred_beat),
      .data_in  (residual),
      .beat_out (coef_beat),
      .next_beat(fwd_next),
      .data_out (coef)
  );

  // Quantization and rate
  beat_t level_beat;
  coef_t [BeatElems-1:0] levels;

  tpz_rdo_quant u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (coef_beat),
      .par_in   (quant_par[LoopCtxW'(coef_beat.ctx)]),
      .coef_in  (coef),
      .beat_out (level_beat),
      .level_out(levels)
  );

  logic rate_done;
  logic [RateW-1:0] rate;
  logic cbf;

  tpz_rdo_rate u_rate (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (level_beat),
      .level_in(levels),
      .cost_in (cfg.tables[job_bank[LoopCtxW'(level_beat.ctx)]].cost),
      .luma_in (job_luma[LoopCtxW'(level_beat.ctx)]),
      .done    (rate_done),
      .done_ctx(rate_ctx),
      .rate    (rate),
      .cbf     (cbf)
  );

  always_ff @(posedge clk) begin
    if (rate_done) begin
      job_rate[LoopCtxW'(rate_ctx)] <= rate;
      job_cbf[LoopCtxW'(rate_ctx)]  <= cbf;
    end
  end

  // Dequantization and inverse transform
  beat_t deq_beat;
  coef_t [BeatElems-1:0] deq_coef;
  beat_t inv_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the valid bit and the context are looked at early
  beat_t inv_next;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t [BeatElems-1:0] inv_res;

  tpz_rdo_dequant u_dequant (
      .clk     (clk),
      .rst_n   (rst_n),
      .beat_in (level_beat),
      .par_in  (dequant_par[LoopCtxW'(level_beat.ctx)]),
      .level_in(levels),
      .beat_out(deq_beat),
      .coef_out(deq_coef)
  );

  tpz_rdo_short #(
      .Inverse(1'b1)
  ) u_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (deq_beat),
      .data_in  (deq_coef),
      .beat_out (inv_beat),
      .next_beat(inv_next),
      .data_out (inv_res)
  );

  // Prediction and original, delayed to meet the inverse transform
  sample_t [DelayStages-1:0][1:0][BeatElems-1:0] delay_q;

  always_ff @(posedge clk) begin
    delay_q[0] <= {orig, pred};
    for (int stage = 1; stage < DelayStages; stage++) delay_q[stage] <= delay_q[stage-1];
  end

  // Reconstruction, formed here for the loop store and the other lane, and again
  // in the recon unit for the SSE and the result edges
  sample_t [BeatElems-1:0] fresh;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      fresh[e] = clip_sample(20'(signed'({1'b0, delay_q[DelayStages-1][0][e]})) + 20'(inv_res[e]),
                             inv_beat.bit_depth_10);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The loop store takes the samples as they are formed
  beat_t recon_beat;
  sample_t [BeatElems-1:0] recon;
  /* verilator lint_on UNUSEDSIGNAL */
  logic recon_done;
  logic [SseW-1:0] sse;
  /* verilator lint_off UNUSEDSIGNAL */
  // A 4x4 block has four edge samples of the 32
  logic [31:0][SampleW-1:0] bottom;
  logic [31:0][SampleW-1:0] right;
  /* verilator lint_on UNUSEDSIGNAL */

  tpz_rdo_recon u_recon (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_in  (inv_beat),
      .res_in   (inv_res),
      .pred_in  (delay_q[DelayStages-1][0]),
      .orig_in  (delay_q[DelayStages-1][1]),
      .beat_out (recon_beat),
      .recon_out(recon),
      .done     (recon_done),
      .done_ctx (recon_ctx),
      .sse      (sse),
      .bottom   (bottom),
      .right    (right)
  );

  // Loop store. The samples are flops, because every slot's edges are shown on
  // the link in every cycle, while the levels are read by commits alone and sit
  // in a RAM. Levels arrive in column order and are kept in raster order.
  sample_t [LoopSlots-1:0][BeatElems-1:0] store_samples;
  coef_t [BeatElems-1:0] level_word;
  logic [LoopSlotW-1:0] read_slot_q;
  logic [LoopSlots-1:0] pending;
  logic [LoopSlots-1:0][LoopCtxW-1:0] owner;
  logic [LoopSlotW-1:0] fresh_slot;
  logic fresh_owned;

  // Slot and owner of the reconstruction are looked up a cycle early, from the
  // inverse transform's next beat, to keep the context lookups off the path from
  // that beat through the link into the other lane and tpz_tree. A job taken in
  // the same cycle may become the slot's owner.
  logic [LoopSlotW-1:0] next_slot;
  logic [LoopCtxW-1:0] next_owner;

  assign next_slot  = job_slot[LoopCtxW'(inv_next.ctx)];
  assign next_owner = take && job.loop_slot == next_slot ? alloc_ctx : owner[next_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) fresh_owned <= 1'b0;
    else fresh_owned <= inv_next.valid && next_owner == LoopCtxW'(inv_next.ctx);
    fresh_slot <= next_slot;
  end

  always_ff @(posedge clk) begin
    if (inv_beat.valid) store_samples[fresh_slot] <= fresh;
    read_slot_q <= store_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (fresh_owned) pending[fresh_slot] <= 1'b0;
      if (take) pending[job.loop_slot] <= 1'b1;
    end
    if (take) owner[job.loop_slot] <= alloc_ctx;
  end

  always_comb begin
    own_link = '0;
    for (int s = 0; s < LoopSlots; s++) begin
      logic now;
      now = fresh_owned && fresh_slot == LoopSlotW'(s);
      own_link.ready[s] = !pending[s] || now;
      for (int k = 0; k < 4; k++) begin
        own_link.right[s][k]  = now ? fresh[4*k+3] : store_samples[s][4*k+3];
        own_link.bottom[s][k] = now ? fresh[12+k] : store_samples[s][12+k];
      end
    end
  end

  assign loop_out = own_link;

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) level_word[4*r+c] = levels[4*c+r];
    end
  end

  tpz_ram_1r1w #(
      .Depth(LoopSlots),
      .Width(BlkLevelW)
  ) u_levels (
      .clk    (clk),
      .wr_en  (level_beat.valid),
      .wr_addr(job_slot[LoopCtxW'(level_beat.ctx)]),
      .wr_data(level_word),
      .rd_en  (1'b1),
      .rd_addr(store_slot),
      .rd_data(store_levels)
  );

  assign store_recon = store_samples[read_slot_q];

  // Results in context order. One that finds the queue empty may leave in the
  // cycle it is finished, and is kept like the others if the port is busy. The
  // ID, rate and flag stay in their context arrays until the result is taken.
  typedef struct packed {
    logic [SseW-1:0] sse;
    sample_t [3:0]   bottom;
    sample_t [3:0]   right;
  } short_result_t;

  short_result_t finished;
  short_result_t kept[LoopCtxDepth];
  short_result_t shown;
  logic [LoopCtxDepth-1:0] kept_valid;
  logic [LoopCtxW-1:0] head_ctx;
  logic bypass;

  assign finished = '{sse: sse, bottom: bottom[3:0], right: right[3:0]};

  assign bypass = recon_done && LoopCtxW'(recon_ctx) == head_ctx && !kept_valid[head_ctx];
  assign shown = bypass ? finished : kept[head_ctx];
  assign result_valid = kept_valid[head_ctx] || bypass;

  always_comb begin
    result = '0;
    result.id = job_id[head_ctx];
    result.sse = shown.sse;
    result.rate = job_rate[head_ctx];
    result.cbf = job_cbf[head_ctx];
    result.bottom[3:0] = shown.bottom;
    result.right[3:0] = shown.right;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid <= '0;
      head_ctx   <= '0;
    end else begin
      if (recon_done && !(bypass && result_pop)) kept_valid[LoopCtxW'(recon_ctx)] <= 1'b1;
      if (result_pop) begin
        kept_valid[head_ctx] <= 1'b0;
        head_ctx <= head_ctx + LoopCtxW'(1);
      end
    end
    if (recon_done) kept[LoopCtxW'(recon_ctx)] <= finished;
  end

endmodule
