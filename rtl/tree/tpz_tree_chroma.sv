// Chroma candidates of one hypothesis. The five candidates go out in groups
// over the scratch slots that hold neither the best one so far nor the other
// hypothesis' chroma winner, each candidate with its Cb and Cr blocks on one
// slot. A group's J comparison starts with its last job and takes each entry
// as soon as that slot's jobs are back. The blocks of a candidate follow the
// luma transform tree and each waits only for the group's blocks before it.
module tpz_tree_chroma
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0] lambda,
    input logic [  CostSumW-1:0] dm_cost,
    input logic [  CostSumW-1:0] other_cost,

    // Hypothesis, with the luma split of its blocks
    input  logic                 start,
    input  logic                 fallback,
    input  logic                 held_valid,
    input  logic  [         1:0] held_slot,
    input  mode_t                luma_mode,
    input  logic  [         3:0] cu_x4,
    input  logic  [         3:0] cu_y4,
    input  logic  [         2:0] cu_log2,
    input  logic  [         3:0] split,
    input  logic                 nxn,
    output logic                 idle,
    output logic                 done,
    output logic  [         1:0] best_slot,
    output logic  [   DistW-1:0] best_dist,
    output logic  [CostSumW-1:0] best_rate,
    output logic  [         2:0] best_cand,

    // Jobs
    output logic req_valid,
    output req_t req,
    input  logic take,

    // Chroma accumulators of the slots
    input  logic [ScratchSlots-1:0][   DistW-1:0] acc_dist,
    input  logic [ScratchSlots-1:0][CostSumW-1:0] acc_rate,
    input  logic [ScratchSlots-1:0][         3:0] acc_pending,
    output logic [ScratchSlots-1:0]               clear
);

  typedef enum logic [2:0] {
    StIdle,
    StGroup,
    StIssue,
    StWait,
    StCmp,
    StEnd
  } state_e;

  function automatic mode_t chroma_mode(input logic [2:0] index, input mode_t luma);
    mode_t base;
    case (index)
      3'd0: base = ModePlanar;
      3'd1: base = ModeVer;
      3'd2: base = ModeHor;
      3'd3: base = ModeDc;
      default: return luma;
    endcase
    return base == luma ? ModeDiag : base;
  endfunction

  function automatic logic [CostSumW-1:0] idx_cost(
      input logic [2:0] index, input logic [CostSumW-1:0] dm, input logic [CostSumW-1:0] other);
    return index == 3'd4 ? dm : other;
  endfunction

  state_e state;
  logic [3:0] blocks;
  logic [15:0][3:0] block_x4;
  logic [15:0][3:0] block_y4;
  logic [15:0][2:0] block_log2;
  logic [15:0][3:0] block_idx;
  logic [2:0] next_cand;
  logic [3:0][2:0] group_cand;
  logic [3:0][1:0] group_slot;
  logic [2:0] group_size;
  logic best_valid;
  logic [3:0] block;
  logic [3:0] issue_index;
  logic [3:0] jobs;

  assign idle = state == StIdle;
  assign done = state == StEnd;
  assign jobs = {group_size, 1'b0};

  // Slots of the next group
  logic [ScratchSlots-1:0] free;

  always_comb begin
    for (int s = 0; s < ScratchSlots; s++) begin
      free[s] = !(held_valid && held_slot == 2'(s)) && !(best_valid && best_slot == 2'(s));
    end
  end

  assign clear = state == StGroup ? free : '0;

  // Cb and Cr of each group member in turn
  always_comb begin
    logic [1:0] member;
    member = issue_index[2:1];
    req = '0;
    req.cu_x4 = cu_x4;
    req.cu_y4 = cu_y4;
    req.cu_log2 = cu_log2;
    req.comp = issue_index[0] ? CompCr : CompCb;
    req.x4 = block_x4[block];
    req.y4 = block_y4[block];
    req.log2 = block_log2[block];
    req.cbf_idx = block_idx[block];
    req.mode = chroma_mode(group_cand[member], luma_mode);
    req.slot = group_slot[member];
    req.src = MapW'(group_slot[member]);
  end

  assign req_valid = state == StIssue && issue_index < jobs;

  // J comparison, the best so far first
  logic cmp_start;
  logic [2:0] cmp_count;
  logic [2:0] feed;
  logic entry_ready;
  logic [DistW-1:0] entry_dist;
  logic [CostSumW-1:0] entry_rate;
  logic [2:0] best_index;
  logic cmp_done;
  logic last_job;

  assign last_job  = take && issue_index + 4'd1 == jobs;
  assign cmp_start = last_job && block + 4'd1 == blocks;
  assign cmp_count = group_size + (best_valid ? 3'd1 : 3'd0);

  always_comb begin
    logic [1:0] member;
    member = best_valid ? 2'(feed - 3'd1) : feed[1:0];
    entry_ready = 1'b1;
    if (best_valid && feed == 3'd0) begin
      entry_dist = acc_dist[best_slot];
      entry_rate = acc_rate[best_slot] + idx_cost(best_cand, dm_cost, other_cost);
    end else begin
      entry_ready = acc_pending[group_slot[member]] == '0;
      entry_dist = acc_dist[group_slot[member]];
      entry_rate = acc_rate[group_slot[member]] + idx_cost(group_cand[member], dm_cost, other_cost);
    end
  end

  assign best_dist = acc_dist[best_slot];
  assign best_rate = acc_rate[best_slot] + idx_cost(best_cand, dm_cost, other_cost);

  tpz_tree_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .start      (cmp_start),
      .count      (cmp_count),
      .feed       (feed),
      .entry_ready(entry_ready),
      .entry_dist (entry_dist),
      .entry_rate (entry_rate),
      .best_index (best_index),
      .done       (cmp_done)
  );

  // Chroma blocks in coding order. Four 4x4 luma blocks of an 8x8 node share
  // one 4x4 chroma block, so an 8x8 CU or NxN has one block per component.
  task automatic build_blocks();
    logic [3:0] cx;
    logic [3:0] cy;
    logic [3:0] count;
    cx = {1'b0, cu_x4[3:1]};
    cy = {1'b0, cu_y4[3:1]};
    count = '0;
    if (cu_log2 == 3'd3 || nxn) begin
      block_x4[0]   <= cx;
      block_y4[0]   <= cy;
      block_log2[0] <= 3'd2;
      block_idx[0]  <= 4'd0;
      count = 4'd1;
    end else begin
      for (int b = 0; b < 4; b++) begin
        if (b == 0 || cu_log2 == 3'd6) begin
          logic [3:0] bx;
          logic [3:0] by;
          logic [2:0] blog2;
          blog2 = cu_log2 == 3'd6 ? 3'd4 : cu_log2 - 3'd1;
          bx = cx + ((b % 2 == 1) ? 4'd4 : 4'd0);
          by = cy + ((b / 2 == 1) ? 4'd4 : 4'd0);
          if (split[b]) begin
            for (int j = 0; j < 4; j++) begin
              logic [3:0] half;
              half = 4'd1 << (blog2 - 3'd3);
              block_x4[count]   <= bx + ((j % 2 == 1) ? half : 4'd0);
              block_y4[count]   <= by + ((j / 2 == 1) ? half : 4'd0);
              block_log2[count] <= blog2 - 3'd1;
              block_idx[count]  <= 4'(4 * b + j);
              count = count + 4'd1;
            end
          end else begin
            block_x4[count]   <= bx;
            block_y4[count]   <= by;
            block_log2[count] <= blog2;
            block_idx[count]  <= 4'(4 * b);
            count = count + 4'd1;
          end
        end
      end
    end
    blocks <= count;
  endtask

  // The group's chroma accumulators are its own, so no pending job means the
  // group's blocks are all back
  logic group_back;

  assign group_back = acc_pending == '0;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      issue_index <= '0;
    end else begin
      if (take) issue_index <= issue_index + 4'd1;
      case (state)
        StIdle: begin
          if (start) begin
            build_blocks();
            next_cand <= fallback ? 3'd4 : 3'd0;
            best_valid <= 1'b0;
            state <= StGroup;
          end
        end
        StGroup: begin
          logic [2:0] size;
          logic [2:0] cand_index;
          size = '0;
          cand_index = next_cand;
          for (int s = 0; s < ScratchSlots; s++) begin
            if (free[s] && cand_index <= 3'd4) begin
              group_cand[size[1:0]] <= cand_index;
              group_slot[size[1:0]] <= 2'(s);
              size = size + 3'd1;
              cand_index = cand_index + 3'd1;
            end
          end
          group_size <= size;
          next_cand <= cand_index;
          block <= '0;
          issue_index <= '0;
          state <= StIssue;
        end
        StIssue: begin
          if (last_job) state <= block + 4'd1 == blocks ? StCmp : StWait;
        end
        StWait: begin
          if (group_back) begin
            block <= block + 4'd1;
            issue_index <= '0;
            state <= StIssue;
          end
        end
        StCmp: begin
          if (cmp_done) begin
            if (!best_valid || best_index != 3'd0) begin
              logic [1:0] member;
              member = best_valid ? 2'(best_index - 3'd1) : best_index[1:0];
              best_slot <= group_slot[member];
              best_cand <= group_cand[member];
            end
            best_valid <= 1'b1;
            state <= next_cand > 3'd4 ? StEnd : StGroup;
          end
        end
        StEnd:   state <= StIdle;
        default: state <= StIdle;
      endcase
    end
  end

endmodule
