// Luma of a 2Nx2N hypothesis. Every candidate is coded in blocks of size L,
// and the first-ranked one also tries the transform split. A block's
// candidates go out together, each split sub-block follows as soon as
// the one before it returns, and the next block starts once the results of
// this block are back. The candidates are then compared in rank order.
module tpz_tree_luma
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0]            lambda,
    input logic [  NumCosts-1:0][CostW-1:0] cost,

    // CU and its candidates, taken with start
    input logic                  start,
    input logic [3:0]            cu_x4,
    input logic [3:0]            cu_y4,
    input logic [2:0]            cu_log2,
    input logic [1:0]            count,
    input logic [2:0][ModeW-1:0] cand,
    input logic                  split_on,
    input logic [2:0][ModeW-1:0] mpm,

    // Jobs
    output logic req_valid,
    output req_t req,
    input  logic take,
    input  logic trial_done,

    // Luma accumulators of the slots
    input  logic [ScratchSlots-1:0][   DistW-1:0] acc_dist,
    input  logic [ScratchSlots-1:0][CostSumW-1:0] acc_rate,
    input  logic [ScratchSlots-1:0][         3:0] acc_pending,
    output logic [ScratchSlots-1:0]               acc_clear,

    // A chosen split trial goes over the first candidate
    output logic       split_copy,
    output logic [1:0] block,
    output logic [3:0] block_x4,
    output logic [3:0] block_y4,
    output logic [2:0] block_log2,

    // Winner
    output logic                finish,
    output logic [         1:0] win,
    output logic [         3:0] split,
    output logic [   DistW-1:0] win_dist,
    output logic [CostSumW-1:0] win_rate
);

  typedef enum logic [2:0] {
    StIdle,
    StBlockStart,
    StIssue,
    StWait,
    StSplitCmp,
    StBlockEnd,
    StCmp
  } state_e;

  function automatic logic [CostSumW-1:0] cost_of(input cost_idx_e index,
                                                  input logic [NumCosts-1:0][CostW-1:0] table_in);
    return CostSumW'(table_in[index]);
  endfunction

  function automatic logic [CostSumW-1:0] mode_cost(input mode_t mode,
                                                    input logic [2:0][ModeW-1:0] list,
                                                    input logic [NumCosts-1:0][CostW-1:0] table_in);
    if (mode == list[0]) return cost_of(CostPrevFlag1, table_in) + cost_of(CostMpmIdx0, table_in);
    if (mode == list[1]) return cost_of(CostPrevFlag1, table_in) + cost_of(CostMpmIdx1, table_in);
    if (mode == list[2]) return cost_of(CostPrevFlag1, table_in) + cost_of(CostMpmIdx2, table_in);
    return cost_of(CostPrevFlag0, table_in) + cost_of(CostRemMode, table_in);
  endfunction

  state_e state;
  logic [2:0][CostSumW-1:0] cand_cost;
  logic [1:0] sub;
  logic [3:0] issue_index;
  logic [3:0] lunits;
  logic [2:0] num_blocks;
  logic last_block;
  logic [3:0] sub_x4;
  logic [3:0] sub_y4;
  logic [DistW-1:0] sum0_dist;
  logic [CostSumW-1:0] sum0_rate;

  assign block_log2 = cu_log2 == 3'd6 ? 3'd5 : cu_log2;
  assign lunits = 4'd1 << (block_log2 - 3'd2);
  assign num_blocks = cu_log2 == 3'd6 ? 3'd4 : 3'd1;
  assign last_block = {1'b0, block} + 3'd1 == num_blocks;
  assign block_x4 = cu_x4 + (block[0] ? lunits : 4'd0);
  assign block_y4 = cu_y4 + (block[1] ? lunits : 4'd0);
  assign sub_x4 = block_x4 + (sub[0] ? lunits >> 1 : 4'd0);
  assign sub_y4 = block_y4 + (sub[1] ? lunits >> 1 : 4'd0);

  // Split flag costs: every block of size L codes its flag, and sub-blocks
  // code a zero flag unless they are 4x4
  logic [CostSumW-1:0] flag_unsplit;
  logic [CostSumW-1:0] flag_split;
  logic [CostSumW-1:0] part_cost;
  logic [CostSumW-1:0] other_flags;

  assign flag_unsplit = cost_of(CostSplitTu0, cost);
  assign flag_split = cost_of(
      CostSplitTu1, cost
  ) + (block_log2 > 3'd3 ? cost_of(
      CostSplitTu0, cost
  ) << 2 : '0);
  assign part_cost = cu_log2 == 3'd3 ? cost_of(CostPart2Nx2N, cost) : '0;
  assign other_flags = cu_log2 == 3'd6 ? flag_unsplit << 2 : flag_unsplit;

  // Jobs of a block: the candidates on their slots, then the split trial
  logic [3:0] others;
  logic [3:0] step_jobs;

  assign others = {2'b00, count} - 4'd1;
  assign step_jobs = 4'd1 + others + (split_on ? 4'd1 : 4'd0);

  always_comb begin
    req = '0;
    req.chain = 1'b1;
    req.cu_x4 = cu_x4;
    req.cu_y4 = cu_y4;
    req.cu_log2 = cu_log2;
    req.trial_src = MapW'(3);
    req.trial_x4 = block_x4;
    req.trial_y4 = block_y4;
    req.trial_log2 = block_log2;
    req.comp = CompY;
    req.x4 = block_x4;
    req.y4 = block_y4;
    req.log2 = block_log2;
    req.cbf_idx = {block, 2'b00};
    if (issue_index <= others) begin
      req.mode = cand[issue_index[1:0]];
      req.slot = issue_index[1:0];
      req.src  = MapW'(issue_index);
    end else begin
      req.mode = cand[0];
      req.slot = 2'd3;
      req.src = MapW'(0);
      req.trial = 1'b1;
      req.x4 = sub_x4;
      req.y4 = sub_y4;
      req.log2 = block_log2 - 3'd1;
      req.cbf_idx = {block, sub};
    end
  end

  assign req_valid = state == StIssue && issue_index < step_jobs;

  // A split sub-block needs only the result of the one before it
  logic trial_pending;
  logic trial_back;
  logic block_back;

  assign trial_back = trial_done || !trial_pending;
  assign block_back = acc_pending == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trial_pending <= 1'b0;
    end else if (take && req.trial) begin
      trial_pending <= 1'b1;
    end else if (trial_done) begin
      trial_pending <= 1'b0;
    end
  end

  // J comparison
  logic cmp_start;
  logic [2:0] cmp_count;
  logic [2:0] cmp_feed;
  logic [DistW-1:0] entry_dist;
  logic [CostSumW-1:0] entry_rate;
  logic [2:0] best_index;
  logic cmp_done;

  tpz_tree_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .start      (cmp_start),
      .count      (cmp_count),
      .feed       (cmp_feed),
      .entry_ready(1'b1),
      .entry_dist (entry_dist),
      .entry_rate (entry_rate),
      .best_index (best_index),
      .done       (cmp_done)
  );

  always_comb begin
    entry_dist = '0;
    entry_rate = '0;
    if (state == StSplitCmp) begin
      if (cmp_feed == 3'd0) begin
        entry_dist = acc_dist[0];
        entry_rate = acc_rate[0] + flag_unsplit;
      end else begin
        entry_dist = acc_dist[3];
        entry_rate = acc_rate[3] + flag_split;
      end
    end else if (cmp_feed == 3'd0) begin
      entry_dist = sum0_dist;
      entry_rate = sum0_rate + cand_cost[0] + part_cost;
    end else begin
      entry_dist = acc_dist[cmp_feed[1:0]];
      entry_rate = acc_rate[cmp_feed[1:0]] + other_flags + cand_cost[cmp_feed[1:0]] + part_cost;
    end
  end

  assign cmp_count = state == StSplitCmp ? 3'd2 : {1'b0, count};

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      issue_index <= '0;
      finish <= 1'b0;
    end else begin
      finish <= 1'b0;
      if (take) issue_index <= issue_index + 4'd1;
      case (state)
        StIdle: begin
          if (start) begin
            for (int k = 0; k < 3; k++) cand_cost[k] <= mode_cost(cand[k], mpm, cost);
            block <= '0;
            sum0_dist <= '0;
            sum0_rate <= '0;
            split <= '0;
            state <= StBlockStart;
          end
        end
        StBlockStart: begin
          sub <= '0;
          issue_index <= '0;
          state <= StIssue;
        end
        StIssue: begin
          if (take && issue_index + 4'd1 == step_jobs) state <= StWait;
        end
        StWait: begin
          if (split_on && sub != 2'd3) begin
            if (trial_back) begin
              sub <= sub + 2'd1;
              issue_index <= others + 4'd1;
              state <= StIssue;
            end
          end else if (block_back) begin
            state <= split_on ? StSplitCmp : StBlockEnd;
          end
        end
        StSplitCmp: begin
          if (cmp_done) begin
            if (best_index == 3'd1) split[block] <= 1'b1;
            state <= StBlockEnd;
          end
        end
        StBlockEnd: begin
          if (split_on && split[block]) begin
            sum0_dist <= sum0_dist + acc_dist[3];
            sum0_rate <= sum0_rate + acc_rate[3] + flag_split;
          end else begin
            sum0_dist <= sum0_dist + acc_dist[0];
            sum0_rate <= sum0_rate + acc_rate[0] + flag_unsplit;
          end
          if (last_block) begin
            state <= StCmp;
          end else begin
            block <= block + 2'd1;
            state <= StBlockStart;
          end
        end
        StCmp: begin
          if (cmp_done) begin
            win <= best_index[1:0];
            if (best_index != 3'd0) split <= '0;
            win_dist <= best_index == 3'd0 ? sum0_dist : acc_dist[best_index[1:0]];
            win_rate <= best_index == 3'd0 ? sum0_rate + cand_cost[0] + part_cost
                : acc_rate[best_index[1:0]] + other_flags + cand_cost[best_index[1:0]] + part_cost;
            finish <= 1'b1;
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Strobes
  always_comb begin
    acc_clear  = '0;
    cmp_start  = 1'b0;
    split_copy = 1'b0;
    case (state)
      StBlockStart: begin
        acc_clear[0] = 1'b1;
        acc_clear[3] = 1'b1;
      end
      StWait: cmp_start = split_on && sub == 2'd3 && block_back;
      StBlockEnd: cmp_start = last_block;
      StSplitCmp: split_copy = cmp_done && best_index == 3'd1;
      default: ;
    endcase
  end

endmodule
