// Luma of a 2Nx2N hypothesis. Every candidate is coded in blocks of size L,
// and the first-ranked one also tries the transform split of each block. The
// trial is the longest chain, so its first sub-block goes out ahead of the
// candidates. The sub-blocks of an 8x8 CU are loop jobs that splice from each
// other, each offered as soon as the one before it is taken. Larger sub-blocks
// are offered while the one before is still in flight, for tpz_tree_lanes to
// hold until their references are back.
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
    output logic                split_loop,
    output logic [   DistW-1:0] win_dist,
    output logic [CostSumW-1:0] win_rate
);

  typedef enum logic [2:0] {
    StIdle,
    StBlockStart,
    StIssue,
    StWait,
    StSplitCmp,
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

  localparam logic [1:0] TrialSlot = 2'd3;

  state_e state;
  logic [2:0][CostSumW-1:0] cand_cost;
  logic [1:0] cand_next;
  logic [2:0] trial_next;
  logic [1:0] sub;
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
  assign sub = trial_next[1:0];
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

  // A block-path sub-block is offered while the one it reads from the slot
  // map is still in flight, and tpz_tree_lanes holds it until that result is
  // back. Only one is held at a time, to keep the lanes' pool open to other
  // requests.
  // Next job
  logic trial_loop;
  logic [2:0] trial_flight;
  logic cands_left;
  logic trial_left;
  logic trial_ready;
  logic pick_trial;

  assign trial_loop  = cu_log2 == 3'd3;
  assign cands_left  = cand_next != count;
  assign trial_left  = split_on && !trial_next[2];
  assign trial_ready = trial_loop || trial_flight <= 3'd1;
  assign pick_trial  = trial_left && trial_ready && (trial_next == '0 || !cands_left);

  always_ff @(posedge clk) begin
    if (!rst_n || state == StBlockStart || state == StIdle && !start) begin
      trial_flight <= '0;
    end else begin
      trial_flight <= trial_flight + 3'(take && pick_trial) - 3'(trial_done);
    end
  end

  // Sub-block b of an 8x8 CU runs in loop slot TrialLoopSlot + b of the trial
  // slot's lane and splices its units inside the CU from the sub-blocks before it
  localparam int unsigned UnitLeft = 1;
  localparam int unsigned UnitCorner = 2;
  localparam int unsigned UnitAbove = 3;
  localparam int unsigned UnitAboveRight = 4;

  function automatic splice_t trial_splice(input logic [1:0] source);
    splice_t unit;
    unit.take = 1'b1;
    unit.lane = TrialSlot[0];
    unit.slot = TrialLoopSlot + LoopSlotW'(source);
    return unit;
  endfunction

  // Only the first-ranked candidate and the trial are chains
  always_comb begin
    req = '0;
    req.cu_x4 = cu_x4;
    req.cu_y4 = cu_y4;
    req.cu_log2 = cu_log2;
    req.trial_src = MapW'(TrialSlot);
    req.trial_x4 = block_x4;
    req.trial_y4 = block_y4;
    req.trial_log2 = block_log2;
    req.comp = CompY;
    req.x4 = block_x4;
    req.y4 = block_y4;
    req.log2 = block_log2;
    req.cbf_idx = {block, 2'b00};
    if (!pick_trial) begin
      req.chain = cand_next == '0;
      req.mode  = cand[cand_next];
      req.slot  = cand_next;
      req.src   = MapW'(cand_next);
    end else begin
      req.chain = 1'b1;
      req.mode = cand[0];
      req.slot = TrialSlot;
      req.src = MapW'(0);
      req.trial = 1'b1;
      req.x4 = sub_x4;
      req.y4 = sub_y4;
      req.log2 = block_log2 - 3'd1;
      req.cbf_idx = {block, sub};
      if (trial_loop) begin
        req.loop = 1'b1;
        req.loop_slot = TrialLoopSlot + LoopSlotW'(sub);
        case (sub)
          2'd1: req.splice[UnitLeft] = trial_splice(2'd0);
          2'd2: begin
            req.splice[UnitAbove] = trial_splice(2'd0);
            req.splice[UnitAboveRight] = trial_splice(2'd1);
          end
          2'd3: begin
            req.splice[UnitLeft]   = trial_splice(2'd2);
            req.splice[UnitCorner] = trial_splice(2'd0);
            req.splice[UnitAbove]  = trial_splice(2'd1);
          end
          default: ;
        endcase
      end
    end
  end

  // The first job goes out in the start cycle, so the block and the job
  // counts are cleared when the unit finishes
  assign req_valid = (state == StIssue || state == StIdle && start) && (cands_left || pick_trial);

  logic block_back;

  assign block_back = acc_pending == '0;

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
        entry_dist = acc_dist[TrialSlot];
        entry_rate = acc_rate[TrialSlot] + flag_split;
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

  // One candidate without the split trial wins without J
  logic single;

  assign single = count == 2'd1 && !split_on;

  // A block ends with its results back, or with its split comparison
  logic block_done;
  logic split_won;

  assign block_done = state == StWait && block_back && !split_on || state == StSplitCmp && cmp_done;
  assign split_won = state == StSplitCmp && best_index == 3'd1;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      block <= '0;
      cand_next <= '0;
      trial_next <= '0;
      finish <= 1'b0;
    end else begin
      finish <= 1'b0;
      if (take) begin
        if (pick_trial) trial_next <= trial_next + 3'd1;
        else cand_next <= cand_next + 2'd1;
      end
      case (state)
        StIdle: begin
          if (start) begin
            for (int k = 0; k < 3; k++) cand_cost[k] <= mode_cost(cand[k], mpm, cost);
            sum0_dist <= '0;
            sum0_rate <= '0;
            split <= '0;
            split_loop <= split_on && trial_loop;
            state <= StIssue;
          end
        end
        StBlockStart: begin
          cand_next <= '0;
          trial_next <= '0;
          state <= StIssue;
        end
        StIssue: begin
          if (!cands_left && !trial_left) state <= StWait;
        end
        StWait: begin
          if (block_back && split_on) state <= StSplitCmp;
        end
        StSplitCmp: begin
          // An 8x8 CU has one block, and its split shows in all four bits,
          // one for each 4x4 word committed from the loop store
          if (cmp_done && split_won) begin
            if (trial_loop) split <= '1;
            else split[block] <= 1'b1;
          end
        end
        StCmp: begin
          if (cmp_done) begin
            win <= best_index[1:0];
            if (best_index != 3'd0) split <= '0;
            win_dist <= best_index == 3'd0 ? sum0_dist : acc_dist[best_index[1:0]];
            win_rate <= best_index == 3'd0 ? sum0_rate + cand_cost[0] + part_cost
                : acc_rate[best_index[1:0]] + other_flags + cand_cost[best_index[1:0]] + part_cost;
            block <= '0;
            cand_next <= '0;
            trial_next <= '0;
            finish <= 1'b1;
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase

      // Block end
      if (block_done) begin
        if (split_won) begin
          sum0_dist <= sum0_dist + acc_dist[TrialSlot];
          sum0_rate <= sum0_rate + acc_rate[TrialSlot] + flag_split;
        end else begin
          sum0_dist <= sum0_dist + acc_dist[0];
          sum0_rate <= sum0_rate + acc_rate[0] + flag_unsplit;
        end
        if (last_block && single) begin
          win <= '0;
          win_dist <= sum0_dist + acc_dist[0];
          win_rate <= sum0_rate + acc_rate[0] + flag_unsplit + cand_cost[0] + part_cost;
          block <= '0;
          cand_next <= '0;
          trial_next <= '0;
          finish <= 1'b1;
          state <= StIdle;
        end else if (last_block) begin
          state <= StCmp;
        end else begin
          block <= block + 2'd1;
          state <= StBlockStart;
        end
      end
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
        acc_clear[TrialSlot] = 1'b1;
      end
      StWait: cmp_start = block_back && (split_on || last_block && !single);
      StSplitCmp: begin
        cmp_start  = cmp_done && last_block && !single;
        split_copy = cmp_done && split_won;
      end
      default: ;
    endcase
  end

endmodule
