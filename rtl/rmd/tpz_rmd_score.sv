// Candidate issue and scoring of the rough search
//
// We take one block context at a time from the gather and send every mode of
// the PU's list to the predictor as one or more beats. The next PU may start
// while the previous one is still being scored, with its whole list when that
// PU cannot change it, or else with the modes known from its parent first.
// SATD totals wait in a queue until their PU's MPMs are known, then get the
// mode rate added and go into the sorted list, whose head is written to the
// candidate store.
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

    input logic satd_valid,
    // The beat fields of the tag are spent in the predictor and the SATD
    /* verilator lint_off UNUSEDSIGNAL */
    input cand_tag_t satd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SatdW-1:0] satd,
    input logic [SatdW-1:0] pair_satd,

    output logic               store_wr_en,
    output logic  [PuIdxW-1:0] store_wr_pu,
    output cand_t              store_wr_entry,

    output logic done
);

  localparam int unsigned ModeRateW = CostW + 1;
  localparam int unsigned ProductW = LambdaRmdW + 2 + ModeRateW;
  localparam int unsigned CountW = $clog2(MaxRmdCands + 1);
  localparam int unsigned TotalsDepth = 2 * MaxRmdCands;
  localparam int unsigned QueueW = $clog2(TotalsDepth);

  typedef enum logic [2:0] {
    SIdle,
    SList,
    SRetry,
    SIssue,
    SFinish,
    SDone
  } state_e;

  typedef struct packed {
    logic [DepthW-1:0] depth;
    logic [PuKW-1:0]   pu_k;
  } pu_t;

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
  logic older_is_parent;
  logic take_finish;
  logic take_first;
  logic take_next;
  logic first_allowed;

  assign older_is_parent = ctx.block.depth == flight[0].depth + 3'd1
      && (ctx.block.pu_k >> 2) == flight[0].pu_k;

  // A new PU may start while one older PU is scored, unless that PU is its
  // parent. In the cycle the older PU is written the mode memory forwards it.
  // 4x4 results leave the SATD earlier than the others, so a change between
  // 4x4 and larger blocks waits until the older PU has left.
  logic size_change;

  assign size_change = (ctx.block.log2_size == 3'd2) != (block.log2_size == 3'd2);

  always_comb begin
    case (flight_count)
      2'd0: first_allowed = 1'b1;
      2'd1: first_allowed = update || (!older_is_parent && !size_change);
      default: first_allowed = 1'b0;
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

  // List of the PU
  logic query;
  logic retry;
  logic list_valid;
  logic [NumModes-1:0] list_mask;
  logic list_early;
  logic [NumModes-1:0] list_known;
  logic list_dependent;
  logic list_usable;
  logic known_only;
  logic [NumModes-1:0] issued;
  logic [NumModes-1:0] pu_mask;
  logic [DepthW-1:0] query_depth;
  logic [PuKW-1:0] query_k;
  pu_t sorting;
  pu_t activate_pu;
  logic [2:0][ModeW-1:0] activate_mpm;
  mode_t [MaxRdoCands-1:0] sort_modes;
  logic [CountW-1:0] sort_count;

  // The list is asked for ahead, while the previous block is issued, unless
  // its parent is still in flight. A list built while an older PU of the same
  // depth is in flight counts only when it is complete without that PU.
  // Otherwise it is built again once that PU is written.
  logic parent_flying;
  logic same_depth_flying;
  logic prefetch;
  logic prefetched;
  logic held;
  logic [NumModes-1:0] held_mask;
  logic [NumModes-1:0] held_known;
  logic held_early;
  logic list_in_valid;
  logic [NumModes-1:0] list_in_mask;
  logic [NumModes-1:0] list_in_known;
  logic list_in_early;

  // Only the left, above, above-left, above-right and below-left PUs enter a list
  function automatic logic neighbour(input logic [PuKW-1:0] pu_k, input logic [PuKW-1:0] other_k);
    logic signed [4:0] dx;
    logic signed [4:0] dy;
    dx = 5'({other_k[6], other_k[4], other_k[2], other_k[0]})
        - 5'({pu_k[6], pu_k[4], pu_k[2], pu_k[0]});
    dy = 5'({other_k[7], other_k[5], other_k[3], other_k[1]})
        - 5'({pu_k[7], pu_k[5], pu_k[3], pu_k[1]});
    return (dx == -5'sd1 && dy >= -5'sd1 && dy <= 5'sd1)
        || (dy == -5'sd1 && dx >= 5'sd0 && dx <= 5'sd1);
  endfunction

  always_comb begin
    parent_flying = 1'b0;
    same_depth_flying = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (2'(i) < flight_count) begin
        if (ctx.block.depth == flight[i].depth + 3'd1
            && (ctx.block.pu_k >> 2) == flight[i].pu_k) begin
          parent_flying = 1'b1;
        end
        if (ctx.block.depth == flight[i].depth && neighbour(ctx.block.pu_k, flight[i].pu_k)) begin
          same_depth_flying = 1'b1;
        end
      end
    end
  end

  assign prefetch = state == SIssue && !known_only && !take_first && ctx_valid && !ctx.block.finish
      && ctx.block.first && !prefetched && !parent_flying;
  assign retry = state == SRetry && (flight_count == 2'd1 || update);
  assign query = prefetch || (take_first && !prefetched) || retry;
  assign query_depth = retry ? block.depth : ctx.block.depth;
  assign query_k = retry ? block.pu_k : ctx.block.pu_k;

  always_ff @(posedge clk) begin
    if (!rst_n) prefetched <= 1'b0;
    else if (start || take_first) prefetched <= 1'b0;
    else if (prefetch) prefetched <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (prefetch) list_dependent <= same_depth_flying;
    else if (take_first && !prefetched) begin
      list_dependent <= flight_count == 2'd1 && !update && same_depth_flying;
    end else if (retry) list_dependent <= 1'b0;
  end

  // A list that arrives before its PU is taken is held
  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else if (start || (state == SList && held)) held <= 1'b0;
    else if (list_valid && state != SList) held <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (list_valid && state != SList) begin
      held_mask  <= list_mask;
      held_known <= list_known;
      held_early <= list_early;
    end
  end

  assign list_in_valid = held || list_valid;
  assign list_in_mask  = held ? held_mask : list_mask;
  assign list_in_known = held ? held_known : list_known;
  assign list_in_early = held ? held_early : list_early;

  tpz_rmd_modes u_modes (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start),
      .save_left        (save_left),
      .left_ctu         (left_ctu),
      .rmd_cap          (rmd_cap),
      .query            (query),
      .query_depth      (query_depth),
      .query_k          (query_k),
      .list_valid       (list_valid),
      .list_mask        (list_mask),
      .list_early       (list_early),
      .list_known       (list_known),
      .mpm_depth        (activate_pu.depth),
      .mpm_k            (activate_pu.pu_k),
      .mpm              (activate_mpm),
      .update           (update),
      .update_depth     (sorting.depth),
      .update_k         (sorting.pu_k),
      .update_best      (sort_modes[0]),
      .update_second    (sort_modes[1]),
      .update_has_second(sort_count > CountW'(1))
  );

  always_ff @(posedge clk) begin
    if (state == SList && list_in_valid) pu_mask <= list_in_mask;
    if (take_first) issued <= '0;
    else if (state == SList && list_in_valid && !list_usable) issued <= list_in_known;
  end

  // Issue: modes in ascending order, beats of each mode in raster order
  logic [NumModes-1:0] pending;
  logic [NumModes-1:0] mask_now;
  logic issuing;
  logic [BeatW:0] beat;
  logic [OrdW-1:0] ordinal;
  mode_t mode;
  mode_t pair_mode;
  logic pair;
  logic [NumModes-1:0] mask_left;
  logic [BeatW:0] beat_count;
  logic mode_last;
  logic beat_last;

  // Issue starts in the cycle the list arrives
  assign list_usable = list_in_early || !list_dependent;
  assign issuing = state == SIssue || (state == SList && list_in_valid);

  always_comb begin
    if (state != SList) mask_now = pending;
    else if (list_usable) mask_now = list_in_mask & ~issued;
    else mask_now = list_in_known;
  end

  // A 4x4 beat carries the two lowest pending modes
  always_comb begin
    logic [NumModes-1:0] after_first;
    mode = '0;
    for (int m = NumModes - 1; m >= 0; m--) begin
      if (mask_now[m]) mode = 6'(m);
    end
    after_first = mask_now & ~(NumModes'(1) << mode);
    pair_mode   = '0;
    for (int m = NumModes - 1; m >= 0; m--) begin
      if (after_first[m]) pair_mode = 6'(m);
    end
    pair = block.log2_size == 3'd2 && after_first != '0;
    mask_left = pair ? after_first & ~(NumModes'(1) << pair_mode) : after_first;
    mode_last = mask_left == '0;
    beat_count = beats_of(block.log2_size);
    beat_last = beat == beat_count - 1'b1;
  end

  always_comb begin
    pred_tag = '0;
    pred_tag.mode = mode;
    pred_tag.pair_mode = pair_mode;
    pred_tag.pair = pair;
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
  assign block_end = issuing && mode_last && beat_last
      && !(state == SList ? !list_usable : known_only);
  assign pred_plain = plain;
  assign pred_smooth = smooth;
  assign pred_dc = dc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SIdle;
      pending <= '0;
      beat <= '0;
      ordinal <= '0;
    end else if (start) begin
      state <= SIdle;
    end else begin
      case (state)
        SIdle:   if (take_finish) state <= SFinish;
        SRetry:  if (retry) state <= SList;
        SList, SIssue: begin
          if (issuing) begin
            state   <= SIssue;
            pending <= mask_now;
            if (state == SList) known_only <= !list_usable;
            if (beat_last) begin
              beat <= '0;
              ordinal <= ordinal + OrdW'(1);
              pending <= mask_left;
              if (mode_last) state <= (state == SList ? !list_usable : known_only) ? SRetry : SIdle;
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
        if (take_first) state <= SList;
        else begin
          pending <= pu_mask;
          state   <= SIssue;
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

  // Quadrant sums of a 64x64 PU, then the queue of candidate totals
  logic [MaxRmdCands-1:0][SatdW-1:0] partial;
  logic [SatdW-1:0] so_far;
  logic push;
  logic pop;

  assign so_far = satd_tag.block_first ? '0 : partial[satd_tag.ordinal];
  assign push   = satd_valid && satd_tag.block_last;

  always_ff @(posedge clk) begin
    if (satd_valid && !satd_tag.block_last) partial[satd_tag.ordinal] <= so_far + satd;
  end

  typedef struct packed {
    logic [SatdW-1:0] satd;
    mode_t mode;
    logic pu_last;
  } total_t;

  total_t [TotalsDepth-1:0] queue;
  logic [QueueW-1:0] queue_head;
  logic [QueueW-1:0] queue_tail;
  logic [QueueW:0] queue_count;
  logic [1:0] push_count;
  logic [1:0] pop_count;
  logic [1:0] insert_count;
  logic bypass;
  logic [1:0] stored_count;
  total_t [1:0] next_total;
  total_t [1:0] head;
  total_t [1:0] entering;

  function automatic logic [QueueW-1:0] wrap(input logic [QueueW-1:0] index,
                                             input logic [1:0] step);
    logic [QueueW:0] sum;
    sum = (QueueW + 1)'(index) + (QueueW + 1)'(step);
    return (sum >= (QueueW + 1)'(TotalsDepth)) ? QueueW'(sum - (QueueW + 1)'(TotalsDepth))
                                               : QueueW'(sum);
  endfunction

  always_comb begin
    push_count = push ? (satd_tag.pair ? 2'd2 : 2'd1) : 2'd0;
    entering[0] = '{
        satd: so_far + satd,
        mode: satd_tag.mode,
        pu_last: satd_tag.pu_last && !satd_tag.pair
    };
    entering[1] = '{satd: pair_satd, mode: satd_tag.pair_mode, pu_last: satd_tag.pu_last};
    head[0] = queue[queue_head];
    head[1] = queue[wrap(queue_head, 2'd1)];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      queue_tail  <= wrap(queue_tail, stored_count);
      queue_head  <= wrap(queue_head, pop_count);
      queue_count <= queue_count + (QueueW + 1)'(stored_count) - (QueueW + 1)'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    if (stored_count != '0) queue[queue_tail] <= entering[0];
    if (stored_count == 2'd2) queue[wrap(queue_tail, 2'd1)] <= entering[1];
  end

  // Sorting PU: activated with its MPMs once the previous one is written
  logic sort_active;
  logic activate;
  logic pop_last;
  logic [2:0][ModeW-1:0] sort_mpm;
  logic [3:0][RateTermW-1:0] rate;

  function automatic logic [RateTermW-1:0] rate_term(input logic [LambdaRmdW+1:0] lambda_value,
                                                     input cost_t flag, input cost_t index);
    logic [ProductW-1:0] product;
    product = ProductW'(lambda_value) * ProductW'(ModeRateW'(flag) + ModeRateW'(index));
    return RateTermW'(product >> 12);
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < 3; i++) rate[i] <= rate_term(lambda, cost_prev1, cost_mpm[i]);
    rate[3] <= rate_term(lambda, cost_prev0, cost_rem);
  end

  assign activate_pu = update ? flight[1] : flight[0];
  assign activate = !sort_active && (update ? flight_count == 2'd2 : flight_count != '0);
  // Two totals leave together unless the first closes its PU. Totals of a
  // single block that find the queue empty go straight to the sorter, one
  // cycle earlier, without the quadrant sum on their path.
  assign bypass = sort_active && queue_count == '0 && push && satd_tag.block_first;
  assign stored_count = bypass ? 2'd0 : push_count;

  always_comb begin
    if (!sort_active || queue_count == '0) pop_count = 2'd0;
    else if (queue_count == (QueueW + 1)'(1) || head[0].pu_last) pop_count = 2'd1;
    else pop_count = 2'd2;
    insert_count = bypass ? push_count : pop_count;
    next_total[0] = bypass ?
    '{satd: satd, mode: satd_tag.mode, pu_last: entering[0].pu_last}
    : head[0];
    next_total[1] = bypass ? entering[1] : head[1];
  end

  assign pop = insert_count != '0;
  assign pop_last = (insert_count == 2'd1 && next_total[0].pu_last)
      || (insert_count == 2'd2 && next_total[1].pu_last);

  always_ff @(posedge clk) begin
    if (!rst_n) sort_active <= 1'b0;
    else if (start) sort_active <= 1'b0;
    else if (activate) sort_active <= 1'b1;
    else if (pop_last) sort_active <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (activate) begin
      sorting  <= activate_pu;
      sort_mpm <= activate_mpm;
    end
  end

  logic [1:0][JrmdW-1:0] insert_cost;
  mode_t [1:0] insert_mode;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      logic [RateTermW-1:0] head_rate;
      head_rate = rate[3];
      for (int i = 2; i >= 0; i--) begin
        if (sort_mpm[i] == next_total[n].mode) head_rate = rate[i];
      end
      insert_cost[n] = JrmdW'(next_total[n].satd) + JrmdW'(head_rate);
      insert_mode[n] = next_total[n].mode;
    end
  end

  tpz_rmd_sort #(
      .JrmdW(JrmdW)
  ) u_sort (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (activate),
      .insert     ({insert_count == 2'd2, pop}),
      .insert_cost(insert_cost),
      .insert_mode(insert_mode),
      .count      (sort_count),
      .modes      (sort_modes)
  );

  // The sorted list is complete one cycle after the PU's last insert
  always_ff @(posedge clk) begin
    if (!rst_n) update <= 1'b0;
    else update <= pop_last;
  end

  always_comb begin
    logic [CountW-1:0] keep;
    keep = (sort_count < CountW'(rdo_count[sorting.depth])) ? sort_count
                                                             : CountW'(rdo_count[sorting.depth]);
    store_wr_entry.count = 2'(keep);
    for (int j = 0; j < MaxRdoCands; j++) begin
      store_wr_entry.mode[j] = (CountW'(j) < keep) ? sort_modes[j] : '0;
    end
  end

  assign store_wr_en = update;
  assign store_wr_pu = PuBase[sorting.depth] + PuIdxW'(sorting.pu_k);

endmodule
