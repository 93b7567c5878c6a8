// Luma of an NxN hypothesis, PU by PU in z-scan order. Both candidates of a
// PU go out side by side as loop jobs on slots a and b, and the PU takes the
// lower J. The next PU splices its units inside the CU from the winners' loop
// slots, and a winner on slot b has its edges copied into slot a, the map the
// CU's finalize copies from. A PU's MPMs come from the modes chosen before it.
module tpz_tree_nxn
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0]            lambda,
    input logic [  NumCosts-1:0][CostW-1:0] cost,

    // CU, its candidates and the two slots, taken with start
    input logic                       start,
    input logic [3:0]                 cu_x4,
    input logic [3:0]                 cu_y4,
    input logic [2:0]                 cu_log2,
    input logic [3:0][1:0]            count,
    input logic [3:0][2:0][ModeW-1:0] cand,
    input logic [1:0]                 slot_a,
    input logic [1:0]                 slot_b,

    // Mode map at the current PU, or at the CU while idle
    output logic  [3:0] pu_x4,
    output logic  [3:0] pu_y4,
    input  mode_t       left_mode,
    input  mode_t       above_mode,

    // Jobs
    output logic req_valid,
    output req_t req,
    input  logic take,

    // Luma accumulators of the slots
    input  logic [ScratchSlots-1:0][   DistW-1:0] acc_dist,
    input  logic [ScratchSlots-1:0][CostSumW-1:0] acc_rate,
    input  logic [ScratchSlots-1:0][         3:0] acc_pending,
    input  logic [ScratchSlots-1:0][        15:0] luma_cbf,
    output logic [ScratchSlots-1:0]               acc_clear,

    // Edges of a slot b winner into slot a
    output logic copy_valid,

    // Progress and winners
    output logic                            pu0_done,
    output mode_t                           pu0_mode,
    output logic                            finish,
    output logic  [         3:0][ModeW-1:0] mode,
    output logic  [         3:0][      1:0] blk_slot,
    output logic  [         3:0]            cbf,
    output logic  [   DistW-1:0]            win_dist,
    output logic  [CostSumW-1:0]            win_rate
);

  typedef enum logic [1:0] {
    StIdle,
    StStart,
    StIssue,
    StCmp
  } state_e;

  function automatic logic [CostSumW-1:0] cost_of(input cost_idx_e index,
                                                  input logic [NumCosts-1:0][CostW-1:0] table_in);
    return CostSumW'(table_in[index]);
  endfunction

  function automatic logic [CostSumW-1:0] mode_cost(input mode_t mode_in,
                                                    input logic [2:0][ModeW-1:0] list,
                                                    input logic [NumCosts-1:0][CostW-1:0] table_in);
    if (mode_in == list[0])
      return cost_of(CostPrevFlag1, table_in) + cost_of(CostMpmIdx0, table_in);
    if (mode_in == list[1])
      return cost_of(CostPrevFlag1, table_in) + cost_of(CostMpmIdx1, table_in);
    if (mode_in == list[2])
      return cost_of(CostPrevFlag1, table_in) + cost_of(CostMpmIdx2, table_in);
    return cost_of(CostPrevFlag0, table_in) + cost_of(CostRemMode, table_in);
  endfunction

  state_e state;
  logic [1:0] pu;
  logic [3:0] issue_index;
  logic [3:0] pu_jobs;
  logic [2:0][CostSumW-1:0] cand_cost;

  assign pu_x4 = state != StIdle ? cu_x4 + {3'b000, pu[0]} : cu_x4;
  assign pu_y4 = state != StIdle ? cu_y4 + {3'b000, pu[1]} : cu_y4;
  assign pu_jobs = {2'b00, count[pu]};
  assign pu0_mode = mode[0];

  // Most probable modes of the current PU
  mode_t mpm_left;
  mode_t mpm_above;
  logic [2:0][ModeW-1:0] mpm;

  assign mpm_left = pu[0] ? mode[pu-2'd1] : left_mode;
  assign mpm_above = pu[1] ? mode[pu-2'd2] : above_mode;
  assign mpm = mpm_list(mpm_left, mpm_above);

  // Jobs of the current PU. Every candidate is a loop job in slot {buffer, PU}
  // of its lane, and the edges inside the CU come from the earlier winners.
  localparam int unsigned UnitLeft = 1;
  localparam int unsigned UnitCorner = 2;
  localparam int unsigned UnitAbove = 3;
  localparam int unsigned UnitAboveRight = 4;

  function automatic splice_t winner_splice(input logic [1:0] source_pu);
    splice_t source;
    source.take = 1'b1;
    source.lane = blk_slot[source_pu][0];
    source.slot = {blk_slot[source_pu][1], source_pu};
    return source;
  endfunction

  always_comb begin
    req = '0;
    req.chain = 1'b1;
    req.cu_x4 = cu_x4;
    req.cu_y4 = cu_y4;
    req.cu_log2 = cu_log2;
    req.comp = CompY;
    req.x4 = pu_x4;
    req.y4 = pu_y4;
    req.log2 = 3'd2;
    req.cbf_idx = {2'b00, pu};
    req.mode = cand[pu][issue_index[1:0]];
    req.slot = issue_index == 4'd0 ? slot_a : slot_b;
    req.src = MapW'(slot_a);
    req.loop = 1'b1;
    req.loop_slot = {req.slot[1], pu};
    case (pu)
      2'd1: req.splice[UnitLeft] = winner_splice(2'd0);
      2'd2: begin
        req.splice[UnitAbove] = winner_splice(2'd0);
        req.splice[UnitAboveRight] = winner_splice(2'd1);
      end
      2'd3: begin
        req.splice[UnitLeft] = winner_splice(2'd2);
        req.splice[UnitCorner] = winner_splice(2'd0);
        req.splice[UnitAbove] = winner_splice(2'd1);
      end
      default: ;
    endcase
  end

  assign req_valid = state == StIssue && issue_index < pu_jobs;

  // J comparison, each entry as soon as its slot's job is back
  logic cmp_start;
  logic [2:0] cmp_feed;
  logic [1:0] entry_slot;
  logic [2:0] best_index;
  logic cmp_done;
  logic win_b;
  logic [1:0] win_slot;

  assign cmp_start  = take && issue_index + 4'd1 == pu_jobs;
  assign entry_slot = cmp_feed == 3'd0 ? slot_a : slot_b;

  tpz_tree_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .start      (cmp_start),
      .count      ({1'b0, count[pu]}),
      .feed       (cmp_feed),
      .entry_ready(acc_pending[entry_slot] == '0),
      .entry_dist (acc_dist[entry_slot]),
      .entry_rate (acc_rate[entry_slot] + cand_cost[cmp_feed[1:0]]),
      .best_index (best_index),
      .done       (cmp_done)
  );

  assign win_b = best_index == 3'd1;
  assign win_slot = win_b ? slot_b : slot_a;
  assign copy_valid = state == StCmp && cmp_done && win_b;

  always_comb begin
    acc_clear = '0;
    if (state == StIssue && issue_index == '0) begin
      acc_clear[slot_a] = 1'b1;
      acc_clear[slot_b] = 1'b1;
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      issue_index <= '0;
      finish <= 1'b0;
      pu0_done <= 1'b0;
    end else begin
      finish <= 1'b0;
      if (take) issue_index <= issue_index + 4'd1;
      case (state)
        StIdle: begin
          if (start) begin
            pu <= '0;
            pu0_done <= 1'b0;
            win_dist <= '0;
            win_rate <= '0;
            state <= StStart;
          end
        end
        StStart: begin
          issue_index <= '0;
          state <= StIssue;
        end
        StIssue: begin
          if (issue_index == '0) begin
            for (int k = 0; k < 3; k++) cand_cost[k] <= mode_cost(cand[pu][k], mpm, cost);
          end
          if (cmp_start) state <= StCmp;
        end
        StCmp: begin
          if (cmp_done) begin
            mode[pu] <= cand[pu][best_index[1:0]];
            blk_slot[pu] <= win_slot;
            cbf[pu] <= luma_cbf[win_slot][{2'b00, pu}];
            win_dist <= win_dist + acc_dist[win_slot];
            win_rate <= win_rate + acc_rate[win_slot] + cand_cost[best_index[1:0]];
            pu0_done <= 1'b1;
            if (pu == 2'd3) begin
              finish <= 1'b1;
              state  <= StIdle;
            end else begin
              pu <= pu + 2'd1;
              issue_index <= '0;
              state <= StIssue;
            end
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

endmodule
