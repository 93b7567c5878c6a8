// Candidate issue and scoring of the rough search
//
// We take one block context at a time from the gather and send every mode of
// the PU's list to the predictor as one or more beats. The next PU starts
// while the one before it is still being sorted. When its list still lacks
// that PU's best mode, we issue the rest of the list first and the missing
// mode last, so the wait overlaps the other candidates. The SATD totals go
// to tpz_rmd_rank, which sorts them and writes the candidate store.
module tpz_rmd_score
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  start,
    input logic                                  left_ctu,
    input logic  [ NumDepths-1:0][  RmdCapW-1:0] rmd_cap,
    input logic  [ NumDepths-1:0][RdoCountW-1:0] rdo_count,
    input logic  [LambdaRmdW+1:0]                lambda,
    input cost_t                                 cost_prev1,
    input cost_t                                 cost_prev0,
    input cost_t [           2:0]                cost_mpm,
    input cost_t                                 cost_rem,

    input  logic ctx_valid,
    output logic ctx_take,
    input  ctx_t ctx,

    output logic      pred_valid,
    output cand_tag_t pred_tag,
    output cref_t     pred_plain,
    output cref_t     pred_smooth,
    output sample_t   pred_dc,

    input logic                  satd_valid,
    input cand_tag_t             satd_tag,
    input logic      [SatdW-1:0] satd,
    input logic      [SatdW-1:0] pair_satd,

    output logic               store_wr_en,
    output logic  [PuIdxW-1:0] store_wr_pu,
    output cand_t              store_wr_entry,
    output pu_t                store_wr_at,
    output logic  [ JrmdW-1:0] store_wr_jrmd,

    output logic done
);


  typedef enum logic [2:0] {
    SIdle,
    SList,
    SIssue,
    STail,
    SFinish,
    SDone
  } state_e;

  state_e state;
  logic save_left;

  // Current block, whose position only matters to the gather
  /* verilator lint_off UNUSEDSIGNAL */
  block_t block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] third;
  cref_t plain;
  cref_t smooth;
  sample_t dc;

  // PUs in flight from their list request to their store write, oldest first
  pu_t [1:0] flight;
  logic [1:0] flight_count;
  logic update;
  pu_t sorting;
  logic take_finish;
  logic take_first;
  logic take_next;
  logic first_allowed;

  function automatic logic parent_of(input logic [DepthW-1:0] depth, input logic [PuKW-1:0] pu_k,
                                     input pu_t pu);
    return depth == pu.depth + 3'd1 && (pu_k >> 2) == pu.pu_k;
  endfunction

  // A new PU may start while up to two older PUs are in flight, the oldest
  // being written in this cycle, unless the one that stays is its parent.
  // 4x4 results leave the SATD earlier than the others, so a change between
  // 4x4 and larger blocks waits until the older PUs have left.
  logic size_change;
  logic parent_older;
  logic parent_younger;

  assign parent_older = parent_of(ctx.block.depth, ctx.block.pu_k, flight[0]);
  assign parent_younger = parent_of(ctx.block.depth, ctx.block.pu_k, flight[1]);
  assign size_change = (ctx.block.log2_size == 3'd2) != (block.log2_size == 3'd2);

  always_comb begin
    case (flight_count)
      2'd0: first_allowed = 1'b1;
      2'd1: first_allowed = update || (!parent_older && !size_change);
      default: first_allowed = update && !parent_younger && !size_change;
    endcase
  end

  // The next block is taken in the cycle of the last beat of the current one
  logic can_take;
  logic block_end;

  assign can_take = state == SIdle || block_end;
  assign take_finish = state == SIdle && ctx_valid && ctx.block.finish && flight_count == '0;
  assign take_first = can_take && ctx_valid && !ctx.block.finish && ctx.block.first
      && first_allowed;
  assign take_next = can_take && ctx_valid && !ctx.block.finish && !ctx.block.first;
  assign ctx_take = take_finish || take_first || take_next;

  always_ff @(posedge clk) begin
    if (take_first || take_next) begin
      block <= ctx.block;
      third <= ctx.third;
      plain <= ctx.plain;
      smooth <= ctx.smooth;
      dc <= ctx.dc;
    end
  end

  // The youngest PU in flight that is not written in this cycle. Its best
  // mode is the only one a new list can still be missing.
  logic pending_valid;
  pu_t  pending;

  assign pending_valid = flight_count == 2'd2 || (flight_count == 2'd1 && !update);
  assign pending = (flight_count == 2'd2) ? flight[1] : flight[0];

  // Sorting PU and its MPMs
  pu_t activate_pu;
  logic [2:0][ModeW-1:0] activate_mpm;
  mode_t [1:0] sort_lead;
  logic sort_has_second;

  // List of the PU, asked for ahead while the previous block is issued, or
  // when the PU is taken
  logic query;
  logic list_valid;
  logic [NumModes-1:0] list_mask;
  logic list_early;
  mode_t list_fallback;
  pu_t list_wait;
  logic list_wait_done;
  mode_t list_wait_best;
  logic parent_flying;
  logic prefetch;
  logic prefetched;

  assign parent_flying = pending_valid && parent_of(ctx.block.depth, ctx.block.pu_k, pending);
  assign prefetch = (state == SIssue || state == STail) && !take_first && ctx_valid
      && !ctx.block.finish && ctx.block.first && !prefetched && !parent_flying
      && (flight_count == 2'd1 || update);
  assign query = prefetch || (take_first && !prefetched);

  always_ff @(posedge clk) begin
    if (!rst_n) prefetched <= 1'b0;
    else if (start || take_first) prefetched <= 1'b0;
    else if (prefetch) prefetched <= 1'b1;
  end

  function automatic logic written_now(input pu_t pu);
    return update && sorting == pu;
  endfunction

  // A list that arrives before its PU is taken is held, and keeps watching
  // for the best mode it waits for. The PU starts from the held list when it
  // is taken, which keeps the hold off the issue path.
  logic held;
  logic [NumModes-1:0] held_mask;
  logic held_early;
  mode_t held_fallback;
  pu_t held_wait;
  logic held_wait_done;
  mode_t held_wait_best;
  logic take_held;
  logic take_arriving;

  assign take_held = take_first && held;
  assign take_arriving = take_first && !held && list_valid && state != SList;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else if (start || take_first) held <= 1'b0;
    else if (list_valid && state != SList) held <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (list_valid && state != SList) begin
      held_mask <= list_mask;
      held_early <= list_early;
      held_fallback <= list_fallback;
      held_wait <= list_wait;
      held_wait_done <= list_wait_done || written_now(list_wait);
      held_wait_best <= list_wait_done ? list_wait_best : sort_lead[0];
    end else if (held && !held_wait_done && written_now(held_wait)) begin
      held_wait_done <= 1'b1;
      held_wait_best <= sort_lead[0];
    end
  end

  tpz_rmd_modes u_modes (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start),
      .save_left        (save_left),
      .left_ctu         (left_ctu),
      .rmd_cap          (rmd_cap),
      .query            (query),
      .query_depth      (ctx.block.depth),
      .query_k          (ctx.block.pu_k),
      .pending_valid    (pending_valid),
      .pending_depth    (pending.depth),
      .pending_k        (pending.pu_k),
      .list_valid       (list_valid),
      .list_mask        (list_mask),
      .list_early       (list_early),
      .list_fallback    (list_fallback),
      .list_wait_depth  (list_wait.depth),
      .list_wait_k      (list_wait.pu_k),
      .list_wait_done   (list_wait_done),
      .list_wait_best   (list_wait_best),
      .mpm_depth        (activate_pu.depth),
      .mpm_k            (activate_pu.pu_k),
      .mpm              (activate_mpm),
      .update           (update),
      .update_depth     (sorting.depth),
      .update_k         (sorting.pu_k),
      .update_best      (sort_lead[0]),
      .update_second    (sort_lead[1]),
      .update_has_second(sort_has_second)
  );

  // List of the current PU. A list that is not early misses one mode, the
  // tail, which is known once the PU it waits for is written. The tail is
  // that PU's best mode, or the fallback when the list already holds it.
  logic [NumModes-1:0] pu_mask;
  logic pu_early;
  mode_t pu_fallback;
  pu_t pu_wait;
  logic pu_wait_done;
  mode_t pu_wait_best;
  logic tail_ready;
  mode_t tail_best;
  mode_t tail_now;
  mode_t tail_mode;

  always_ff @(posedge clk) begin
    if (take_held) begin
      pu_mask <= held_mask;
      pu_early <= held_early;
      pu_fallback <= held_fallback;
      pu_wait <= held_wait;
      pu_wait_done <= held_wait_done || written_now(held_wait);
      pu_wait_best <= held_wait_done ? held_wait_best : sort_lead[0];
    end else if (take_arriving || (state == SList && list_valid)) begin
      pu_mask <= list_mask;
      pu_early <= list_early;
      pu_fallback <= list_fallback;
      pu_wait <= list_wait;
      pu_wait_done <= list_wait_done || written_now(list_wait);
      pu_wait_best <= list_wait_done ? list_wait_best : sort_lead[0];
    end else if (!pu_wait_done && written_now(pu_wait)) begin
      pu_wait_done <= 1'b1;
      pu_wait_best <= sort_lead[0];
    end
  end

  assign tail_ready = pu_wait_done || written_now(pu_wait);
  assign tail_best  = pu_wait_done ? pu_wait_best : sort_lead[0];
  assign tail_now   = pu_mask[tail_best] ? pu_fallback : tail_best;

  // Issue: modes in ascending order, beats of each mode in raster order, and
  // the tail last. A 4x4 beat carries the two lowest pending modes, so a
  // waiting 4x4 list keeps an odd mode back to go with the tail.
  logic [NumModes-1:0] modes_left;
  logic [NumModes-1:0] mask_now;
  logic waiting_now;
  logic block_4x4;
  logic issuing;
  logic [BeatW:0] beat;
  logic [OrdW-1:0] ordinal;
  mode_t mode;
  mode_t pair_mode;
  logic pair;
  logic [NumModes-1:0] after_first;
  logic [NumModes-1:0] mask_left;
  logic [BeatW:0] beat_count;
  logic beat_last;
  logic [5:0] mode_count;
  logic [5:0] group_need;
  logic group_ready;
  logic rest_done;
  logic tail_beat;

  assign block_4x4 = block.log2_size == 3'd2;
  assign mask_now = (state == SList) ? list_mask : modes_left;
  assign waiting_now = (state == SList) ? !list_early : !pu_early;

  always_comb begin
    mode = '0;
    for (int m = NumModes - 1; m >= 0; m--) begin
      if (mask_now[m]) mode = 6'(m);
    end
    after_first = mask_now & ~(NumModes'(1) << mode);
    pair_mode   = '0;
    for (int m = NumModes - 1; m >= 0; m--) begin
      if (after_first[m]) pair_mode = 6'(m);
    end
    pair = block_4x4 && after_first != '0;
    mask_left = pair ? after_first & ~(NumModes'(1) << pair_mode) : after_first;
    beat_count = beats_of(block.log2_size);
    beat_last = beat == beat_count - 1'b1;

    // Counted from the mask itself to keep these flags off the two encoders.
    // A group starts only with modes to spare for the tail beat.
    mode_count = '0;
    for (int m = 0; m < NumModes; m++) mode_count = mode_count + 6'(mask_now[m]);
    group_need  = (waiting_now && block_4x4) ? 6'd2 : 6'd1;
    group_ready = beat != '0 || mode_count >= group_need;
    rest_done   = mode_count <= group_need + 6'(block_4x4);

    // Tail beat: a kept 4x4 mode with the tail as its pair, or the tail alone
    tail_beat   = state == STail;
    if (tail_beat) begin
      if (block_4x4 && modes_left != '0) begin
        pair = 1'b1;
        pair_mode = (beat == '0) ? tail_now : tail_mode;
      end else begin
        pair = 1'b0;
        mode = (beat == '0) ? tail_now : tail_mode;
      end
    end
  end

  assign issuing = ((state == SIssue || (state == SList && list_valid)) && group_ready)
      || (state == STail && (beat != '0 || tail_ready));

  always_comb begin
    pred_tag = '0;
    pred_tag.mode = mode;
    pred_tag.pair_mode = pair_mode;
    pred_tag.pair = pair;
    pred_tag.sub = block_4x4 ? block.pu_k[1:0] : 2'd0;
    pred_tag.ordinal = ordinal;
    pred_tag.log2_size = block.log2_size;
    pred_tag.beat = BeatW'(beat);
    pred_tag.third = third;
    pred_tag.half_satd = block.log2_size == 3'd5 && block.depth <= 3'd1;
    pred_tag.beat_last = beat_last;
    pred_tag.block_first = block.first;
    pred_tag.block_last = block.last;
    pred_tag.pu_last = block.last && block_end;
  end

  assign pred_valid = issuing;
  assign block_end = issuing && beat_last && (tail_beat || (rest_done && !waiting_now));
  assign pred_plain = plain;
  assign pred_smooth = smooth;
  assign pred_dc = dc;

  always_ff @(posedge clk) begin
    if (state == STail && beat == '0) tail_mode <= tail_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SIdle;
      modes_left <= '0;
      beat <= '0;
      ordinal <= '0;
    end else if (start) begin
      state <= SIdle;
    end else begin
      case (state)
        SIdle:   if (take_finish) state <= SFinish;
        SList, SIssue: begin
          if (state == SList && list_valid) begin
            state <= (!list_early && !group_ready) ? STail : SIssue;
            modes_left <= list_mask;
          end
          if (issuing) begin
            if (beat_last) begin
              beat <= '0;
              ordinal <= ordinal + OrdW'(1);
              modes_left <= mask_left;
              if (rest_done) state <= waiting_now ? STail : SIdle;
            end else beat <= beat + 1'b1;
          end else if (state == SIssue && !group_ready) begin
            state <= STail;
          end
        end
        STail: begin
          if (issuing) begin
            if (beat_last) begin
              beat  <= '0;
              state <= SIdle;
            end else beat <= beat + 1'b1;
          end
        end
        SFinish: state <= SDone;
        SDone:   ;
        default: state <= SIdle;
      endcase

      if (take_first || take_next) begin
        beat <= '0;
        ordinal <= '0;
        if (take_held) begin
          modes_left <= held_mask;
          state <= SIssue;
        end else if (take_arriving) begin
          modes_left <= list_mask;
          state <= SIssue;
        end else if (take_first) state <= SList;
        else begin
          modes_left <= pu_mask;
          state <= SIssue;
        end
      end
    end
  end

  assign save_left = state == SFinish;
  assign done = state == SDone;

  always_ff @(posedge clk) begin
    if (!rst_n) flight_count <= '0;
    else if (start) flight_count <= '0;
    else flight_count <= flight_count + 2'(take_first) - 2'(update);
  end

  always_ff @(posedge clk) begin
    if (update) flight[0] <= flight[1];
    if (take_first) begin
      if (flight_count == 2'd0 || (flight_count == 2'd1 && update)) begin
        flight[0] <= '{depth: ctx.block.depth, pu_k: ctx.block.pu_k};
      end else flight[1] <= '{depth: ctx.block.depth, pu_k: ctx.block.pu_k};
    end
  end

  tpz_rmd_rank u_rank (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .rdo_count      (rdo_count),
      .lambda         (lambda),
      .cost_prev1     (cost_prev1),
      .cost_prev0     (cost_prev0),
      .cost_mpm       (cost_mpm),
      .cost_rem       (cost_rem),
      .satd_valid     (satd_valid),
      .satd_tag       (satd_tag),
      .satd           (satd),
      .pair_satd      (pair_satd),
      .flight_count   (flight_count),
      .flight         (flight),
      .activate_pu    (activate_pu),
      .activate_mpm   (activate_mpm),
      .update         (update),
      .sorting        (sorting),
      .sort_lead      (sort_lead),
      .sort_has_second(sort_has_second),
      .store_wr_en    (store_wr_en),
      .store_wr_pu    (store_wr_pu),
      .store_wr_entry (store_wr_entry),
      .store_wr_jrmd  (store_wr_jrmd)
  );

  assign store_wr_at = sorting;

endmodule
