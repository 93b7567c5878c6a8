// Luma of an NxN hypothesis. Candidate a of every PU runs on lane 0 and
// candidate b on lane 1, all as speculative loop jobs. As soon as a PU's jobs
// are taken we offer the next PU once spliced from each candidate (branches A
// and B), and the J comparison of the PU later says which branch survives. The
// winner of every PU has its held edges written into the map of map_slot.
module tpz_tree_nxn
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0]            lambda,
    input logic [  NumCosts-1:0][CostW-1:0] cost,

    // CU and its candidates, stable from start to finish
    input logic                       start,
    input logic [3:0]                 cu_x4,
    input logic [3:0]                 cu_y4,
    input logic [2:0]                 cu_log2,
    input logic [3:0][1:0]            count,
    input logic [3:0][2:0][ModeW-1:0] cand,
    input logic [1:0]                 map_slot,

    // Mode map at the PU being decided, or at the CU while idle
    output logic  [3:0] pu_x4,
    output logic  [3:0] pu_y4,
    input  mode_t       left_mode,
    input  mode_t       above_mode,

    // Jobs and their results
    output logic  req_valid,
    output req_t  req,
    input  logic  take,
    input  logic  done_valid,
    // The flag index and buffer of a result are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  done_t done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Held edges of a PU winner
    output logic                 edge_valid,
    output logic                 edge_lane,
    output logic [LoopSlotW-1:0] edge_slot,
    output logic [          3:0] edge_x4,
    output logic [          3:0] edge_y4,
    input  logic                 edge_ready,

    // Progress and winners
    output logic                                pu0_done,
    output mode_t                               pu0_mode,
    output logic                                finish,
    output logic  [         3:0][    ModeW-1:0] mode,
    output logic  [         3:0][          1:0] blk_slot,
    output logic  [         3:0][LoopSlotW-1:0] blk_loop_slot,
    output logic  [         3:0]                cbf,
    output logic  [   DistW-1:0]                win_dist,
    output logic  [CostSumW-1:0]                win_rate
);

  localparam int unsigned NxnSlots = 8;
  localparam int unsigned UnitLeft = 1;
  localparam int unsigned UnitCorner = 2;
  localparam int unsigned UnitAbove = 3;
  localparam int unsigned UnitAboveRight = 4;

  typedef enum logic [1:0] {
    StIdle,
    StDrain,
    StRun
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

  // Jobs of a PU as bits {branch, candidate}: branch B exists where the PU
  // before it has two candidates
  function automatic logic [3:0] pu_jobs(input logic [1:0] pu, input logic [3:0][1:0] counts);
    logic two_cands;
    logic two_branches;
    two_cands = counts[pu] == 2'd2;
    two_branches = pu != 2'd0 && counts[pu-2'd1] == 2'd2;
    return {two_cands && two_branches, two_branches, two_cands, 1'b1};
  endfunction

  // Loop slot {PU, branch} on the lane of the candidate
  function automatic logic [2:0] slot_of(input logic [1:0] pu, input logic from_b);
    return {pu, from_b};
  endfunction

  state_e state;
  logic [2:0] decided;
  logic [1:0] head;
  logic [3:0] win;
  logic [3:0] branch;

  assign head = decided[1:0];
  assign pu_x4 = state != StIdle ? cu_x4 + {3'b000, head[0]} : cu_x4;
  assign pu_y4 = state != StIdle ? cu_y4 + {3'b000, head[1]} : cu_y4;
  assign pu0_mode = mode[0];

  // The branch that survives in a PU is the winner of the PU before it
  assign branch = {win[2:0], 1'b0};

  // Results by lane and loop slot
  logic [1:0][NxnSlots-1:0][1:0] outstanding;
  logic [1:0][NxnSlots-1:0] fresh;
  logic [1:0][NxnSlots-1:0][SseW-1:0] result_sse;
  logic [1:0][NxnSlots-1:0][RateW-1:0] result_rate;
  logic [1:0][NxnSlots-1:0] result_cbf;
  logic ours;
  logic clean;
  logic job_cand;
  logic [2:0] job_slot;

  assign ours = done_valid && done.loop && done.spec && done.comp == CompY
      && done.loop_slot < LoopSlotW'(NxnSlots);
  assign clean = outstanding == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < NxnSlots; s++) begin
          logic issued;
          logic returned;
          issued   = take && job_cand == 1'(l) && job_slot == 3'(s);
          returned = ours && done.slot[0] == 1'(l) && done.loop_slot[2:0] == 3'(s);
          outstanding[l][s] <= outstanding[l][s] + 2'(issued) - 2'(returned);
        end
      end
    end
  end

  // A stale result of the previous CU on the same slot comes back before ours,
  // because loop results of a lane return in issue order
  always_ff @(posedge clk) begin
    if (ours) begin
      result_sse[done.slot[0]][done.loop_slot[2:0]]  <= done.sse;
      result_rate[done.slot[0]][done.loop_slot[2:0]] <= done.rate;
      result_cbf[done.slot[0]][done.loop_slot[2:0]]  <= done.cbf;
    end
  end

  always_ff @(posedge clk) begin
    if (state == StIdle) fresh <= '0;
    else if (take) fresh[job_cand][job_slot] <= 1'b1;
  end

  // Offer, PU by PU. PU k needs PU k - 2 decided, which names the branch of
  // PU k - 1 it splices from.
  logic [1:0] offer_pu;
  logic [3:0] offer_left;
  logic [1:0] job_index;
  logic job_branch;
  logic offer_allowed;

  always_comb begin
    job_index = 2'd0;
    for (int i = 3; i >= 0; i--) begin
      if (offer_left[i]) job_index = 2'(i);
    end
  end

  assign job_cand = job_index[0];
  assign job_branch = job_index[1];
  assign job_slot = slot_of(offer_pu, job_branch);
  assign offer_allowed = offer_pu[1] == 1'b0 || decided >= {1'b0, offer_pu} - 3'd1;
  assign req_valid = state == StRun && offer_left != '0 && offer_allowed;

  function automatic splice_t source_of(input logic [1:0] pu, input logic lane,
                                        input logic [3:0] branches);
    splice_t source;
    source.take = 1'b1;
    source.lane = lane;
    source.slot = {1'b0, slot_of(pu, branches[pu])};
    return source;
  endfunction

  always_comb begin
    req = '0;
    req.chain = 1'b1;
    req.spec = 1'b1;
    req.loop = 1'b1;
    req.cu_x4 = cu_x4;
    req.cu_y4 = cu_y4;
    req.cu_log2 = cu_log2;
    req.comp = CompY;
    req.x4 = cu_x4 + {3'b000, offer_pu[0]};
    req.y4 = cu_y4 + {3'b000, offer_pu[1]};
    req.log2 = 3'd2;
    req.cbf_idx = {2'b00, offer_pu};
    req.mode = cand[offer_pu][{1'b0, job_cand}];
    req.slot = {1'b0, job_cand};
    req.src = MapW'(map_slot);
    req.loop_slot = {1'b0, job_slot};
    case (offer_pu)
      2'd1: req.splice[UnitLeft] = source_of(2'd0, job_branch, branch);
      2'd2: begin
        req.splice[UnitAbove] = source_of(2'd0, win[0], branch);
        req.splice[UnitAboveRight] = source_of(2'd1, job_branch, branch);
      end
      2'd3: begin
        req.splice[UnitLeft]   = source_of(2'd2, job_branch, branch);
        req.splice[UnitCorner] = source_of(2'd0, win[0], branch);
        req.splice[UnitAbove]  = source_of(2'd1, win[1], branch);
      end
      default: ;
    endcase
  end

  // Mode costs of the PU being decided, a cycle after it becomes the head
  mode_t mpm_left;
  mode_t mpm_above;
  logic [2:0][ModeW-1:0] mpm;
  logic costs_valid;
  logic [1:0][CostSumW-1:0] cand_cost;

  assign mpm_left = head[0] ? mode[head-2'd1] : left_mode;
  assign mpm_above = head[1] ? mode[head-2'd2] : above_mode;
  assign mpm = mpm_list(mpm_left, mpm_above);

  // J of each candidate of the head as soon as its result is in, taken
  // straight from the result when it arrives
  logic [2:0] head_slot;
  logic need_b;
  logic [1:0] entry_ready;
  logic [1:0] entry_now;
  logic [1:0] want;
  logic [1:0] fed;
  logic feed_valid;
  logic feed_cand;
  logic feed_now;
  logic [2:0] feed_tags;
  logic j_valid;
  logic [JW-1:0] j;
  logic [1:0] have;
  logic [1:0][JW-1:0] held_j;
  logic decide;
  logic win_now;

  assign head_slot = slot_of(head, branch[head]);
  assign need_b = count[head] == 2'd2;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      entry_ready[c] = fresh[c][head_slot] && outstanding[c][head_slot] == '0;
      entry_now[c] = ours && done.slot[0] == 1'(c) && done.loop_slot[2:0] == head_slot
          && fresh[c][head_slot] && outstanding[c][head_slot] == 2'd1;
      want[c] = state == StRun && !decided[2] && costs_valid && !fed[c]
          && (entry_ready[c] || entry_now[c]);
    end
    want[1] = want[1] && need_b;
  end

  assign feed_valid = want != '0;
  assign feed_cand  = !want[0];
  assign feed_now   = entry_now[feed_cand];

  tpz_tree_rdcost u_cost (
      .clk(clk),
      .rst_n(rst_n),
      .lambda(lambda),
      .in_valid(feed_valid),
      .in_dist(DistW'(feed_now ? done.sse : result_sse[feed_cand][head_slot])),
      .in_rate  (CostSumW'(feed_now ? done.rate : result_rate[feed_cand][head_slot])
          + cand_cost[feed_cand]),
      .out_valid(j_valid),
      .out_j(j)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) feed_tags <= '0;
    else feed_tags <= {feed_tags[1:0], feed_cand};
  end

  // Candidate b wins only with a strictly lower J
  assign decide  = j_valid && (feed_tags[2] ? have[0] : !need_b || have[1]);
  assign win_now = feed_tags[2] ? j < held_j[0] : need_b && held_j[1] < j;

  // Held edges of the winners, lowest PU first
  logic [3:0] edge_left;
  logic [1:0] edge_pu;

  always_comb begin
    edge_pu = 2'd0;
    for (int p = 3; p >= 0; p--) begin
      if (edge_left[p]) edge_pu = 2'(p);
    end
  end

  assign edge_valid = edge_left != '0;
  assign edge_lane = win[edge_pu];
  assign edge_slot = {1'b0, slot_of(edge_pu, branch[edge_pu])};
  assign edge_x4 = cu_x4 + {3'b000, edge_pu[0]};
  assign edge_y4 = cu_y4 + {3'b000, edge_pu[1]};

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      finish <= 1'b0;
      pu0_done <= 1'b0;
      decided <= '0;
      offer_left <= '0;
      edge_left <= '0;
      costs_valid <= 1'b0;
      fed <= '0;
      have <= '0;
    end else begin
      finish <= 1'b0;

      case (state)
        StIdle: begin
          if (start) begin
            pu0_done <= 1'b0;
            decided <= '0;
            win <= '0;
            offer_pu <= '0;
            offer_left <= '0;
            edge_left <= '0;
            costs_valid <= 1'b0;
            fed <= '0;
            have <= '0;
            win_dist <= '0;
            win_rate <= '0;
            state <= StDrain;
          end
        end

        // PU 0 reuses slots that jobs of the previous CU may still name
        StDrain: begin
          if (clean) begin
            offer_left <= pu_jobs(2'd0, count);
            state <= StRun;
          end
        end

        StRun: begin
          if (req_valid && take) begin
            offer_left[job_index] <= 1'b0;
            if (offer_left == 4'b0001 << job_index && offer_pu != 2'd3) begin
              offer_pu   <= offer_pu + 2'd1;
              offer_left <= pu_jobs(offer_pu + 2'd1, count);
            end
          end

          if (!costs_valid && !decided[2]) begin
            for (int c = 0; c < 2; c++) cand_cost[c] <= mode_cost(cand[head][c], mpm, cost);
            costs_valid <= 1'b1;
          end
          if (feed_valid) fed[feed_cand] <= 1'b1;

          if (j_valid) begin
            held_j[feed_tags[2]] <= j;
            have[feed_tags[2]]   <= 1'b1;
          end
          if (decide) begin
            mode[head] <= cand[head][{1'b0, win_now}];
            win[head] <= win_now;
            blk_slot[head] <= {1'b0, win_now};
            blk_loop_slot[head] <= {1'b0, head_slot};
            cbf[head] <= result_cbf[win_now][head_slot];
            win_dist <= win_dist + DistW'(result_sse[win_now][head_slot]);
            win_rate <= win_rate + CostSumW'(result_rate[win_now][head_slot]) + cand_cost[win_now];
            edge_left[head] <= 1'b1;
            decided <= decided + 3'd1;
            costs_valid <= 1'b0;
            fed <= '0;
            have <= '0;
            if (head == 2'd0) pu0_done <= 1'b1;
          end

          if (edge_valid && edge_ready) edge_left[edge_pu] <= 1'b0;

          if (decided[2] && edge_left == '0) begin
            finish <= 1'b1;
            state  <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

endmodule
