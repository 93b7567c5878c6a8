// Candidate totals and sorting of the rough search
//
// SATD totals wait in a queue until their PU becomes the sorting PU, which
// happens once the PU before it is written, with its MPMs looked up then. Two
// totals a cycle get their mode rate and go into the sorter, and the head of
// the sorted list is written to the candidate store one cycle after the PU's
// last total.
module tpz_rmd_rank
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  start,
    input logic  [ NumDepths-1:0][RdoCountW-1:0] rdo_count,
    input logic  [LambdaRmdW+1:0]                lambda,
    input cost_t                                 cost_prev1,
    input cost_t                                 cost_prev0,
    input cost_t [           2:0]                cost_mpm,
    input cost_t                                 cost_rem,

    input logic satd_valid,
    // The beat fields of the tag are spent in the predictor and the SATD
    /* verilator lint_off UNUSEDSIGNAL */
    input cand_tag_t satd_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SatdW-1:0] satd,
    input logic [SatdW-1:0] pair_satd,

    input  logic [1:0]            flight_count,
    input  pu_t  [1:0]            flight,
    output pu_t                   activate_pu,
    input  logic [2:0][ModeW-1:0] activate_mpm,

    output logic               update,
    output pu_t                sorting,
    output mode_t [       1:0] sort_lead,
    output logic               sort_has_second,
    output logic               store_wr_en,
    output logic  [PuIdxW-1:0] store_wr_pu,
    output cand_t              store_wr_entry,
    output logic  [ JrmdW-1:0] store_wr_jrmd
);

  localparam int unsigned CountW = $clog2(MaxRmdCands + 1);
  localparam int unsigned ModeRateW = CostW + 1;
  localparam int unsigned ProductW = LambdaRmdW + 2 + ModeRateW;
  localparam int unsigned TotalsDepth = 2 * MaxRmdCands;
  localparam int unsigned QueueW = $clog2(TotalsDepth);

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

  logic [CountW-1:0] sort_count;
  mode_t [MaxRdoCands-1:0] sort_modes;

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
      .modes      (sort_modes),
      .lead_cost  (store_wr_jrmd)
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

  assign sort_lead = sort_modes[1:0];
  assign sort_has_second = sort_count > CountW'(1);
  assign store_wr_en = update;
  assign store_wr_pu = PuBase[sorting.depth] + PuIdxW'(sorting.pu_k);

endmodule
