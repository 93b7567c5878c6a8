// Unsplit hypotheses of one CU: 2Nx2N luma candidates with the transform split
// trial, chroma candidates, and NxN PU by PU. We issue the independent jobs of
// a step together and compare J in rank order as their results come in,
// keeping the winners in the scratch slots. The chroma candidates run in
// tpz_tree_chroma, so the 2Nx2N chroma goes on beside the NxN PUs. When the walk keeps the CU, the
// finalize step commits the winner, copies its edges and modes and writes its
// decision list entries.
module tpz_tree_eval
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0]            lambda,
    input logic [  NumCosts-1:0][CostW-1:0] cost,
    input logic                             fs_half,

    // Evaluation of a CU
    input  logic                 start,
    input  logic  [         3:0] cu_x4,
    input  logic  [         3:0] cu_y4,
    input  logic  [         2:0] cu_log2,
    input  logic                 has_2n,
    input  logic                 has_nxn,
    input  logic                 tu_split,
    input  logic                 fallback,
    input  cand_t                cand,
    input  cand_t [         3:0] cand_nxn,
    output logic                 eval_done,
    output logic  [   DistW-1:0] hyp_dist,
    output logic  [CostSumW-1:0] hyp_rate,

    // Finalize of the evaluated CU
    input  logic               fin_start,
    input  logic [DlAddrW-1:0] fin_dl_addr,
    input  logic [        2:0] fin_split_count,
    input  logic [        3:0] fin_split_bits,
    output logic               fin_done,
    output logic [DlAddrW-1:0] fin_dl_next,

    // Jobs
    output logic  req_valid,
    output req_t  req,
    input  logic  req_ready,
    input  logic  lanes_idle,
    input  logic  done_valid,
    input  done_t done,

    // Map copies
    output logic             copy_valid,
    output logic  [MapW-1:0] copy_from,
    output logic  [MapW-1:0] copy_to,
    output comp_e            copy_comp,
    output logic  [     3:0] copy_x4,
    output logic  [     3:0] copy_y4,
    output logic  [     2:0] copy_log2,

    // Mode map
    output logic  [3:0]            pu_x4,
    output logic  [3:0]            pu_y4,
    input  mode_t                  left_mode,
    input  mode_t                  above_mode,
    output logic                   fill_valid,
    output logic  [2:0]            fill_log2,
    output logic  [3:0][ModeW-1:0] fill_mode,

    // Commits and decision list
    output logic                    commit_req_valid,
    output logic                    commit_req_lane,
    output commit_t                 commit_req,
    input  logic                    commit_req_ready,
    output logic                    dl_wr_en,
    output logic      [DlAddrW-1:0] dl_wr_addr,
    output dl_entry_t               dl_wr_data
);

  typedef enum logic [4:0] {
    StIdle,
    StLumaSetup,
    StBlockStart,
    StLumaIssue,
    StLumaWait,
    StSplitCmp,
    StBlockEnd,
    StLumaCmp,
    StChromaRun,
    StPuStart,
    StPuIssue,
    StPuCmp,
    StPuDone,
    StHypCmp,
    StResult,
    StHold,
    StFin
  } state_e;

  state_e state;
  logic   chroma_go;
  logic   chroma_nxn;
  logic   chroma_done;
  hyp_t   hyp_2n;
  hyp_t   hyp_nxn;
  hyp_t   final_hyp;
  logic   nxn_phase;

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

  // CU latched at start
  logic [3:0] cx4;
  logic [3:0] cy4;
  logic [2:0] clog2;
  logic [2:0] llog2;
  logic [3:0] lunits;
  logic [2:0] num_blocks;
  logic do_2n;
  logic do_nxn;
  logic do_split;
  logic fb;
  logic [1:0] luma_count;
  logic [2:0][ModeW-1:0] luma_cand;
  logic [3:0][1:0] nxn_count;
  logic [3:0][2:0][ModeW-1:0] nxn_cand;

  assign llog2 = clog2 == 3'd6 ? 3'd5 : clog2;
  assign lunits = 4'd1 << (llog2 - 3'd2);
  assign num_blocks = clog2 == 3'd6 ? 3'd4 : 3'd1;

  always_ff @(posedge clk) begin
    if (start) begin
      cx4        <= cu_x4;
      cy4        <= cu_y4;
      clog2      <= cu_log2;
      do_2n      <= has_2n;
      do_nxn     <= has_nxn && !(fallback && has_2n);
      do_split   <= tu_split;
      fb         <= fallback;
      luma_count <= fallback ? 2'd1 : cand.count;
      luma_cand  <= cand.mode;
      for (int i = 0; i < 4; i++) begin
        nxn_count[i] <= (fallback || cand_nxn[i].count == 2'd1) ? 2'd1 : 2'd2;
        nxn_cand[i]  <= cand_nxn[i].mode;
      end
    end
  end

  // Accumulators per slot, luma 0 to 3 and chroma 4 to 7, with coded block flags
  logic [NumAccs-1:0][DistW-1:0] acc_dist;
  logic [NumAccs-1:0][CostSumW-1:0] acc_rate;
  logic [ScratchSlots-1:0][15:0] luma_cbf;
  logic [ScratchSlots-1:0][1:0][15:0] chroma_cbf;
  logic [NumAccs-1:0] acc_clear;
  logic [ScratchSlots-1:0] chroma_clear;
  logic split_copy;

  // Step counters
  logic [1:0] block;
  logic [1:0] sub;
  logic [3:0] issue_index;
  logic [1:0] pu;

  logic [3:0] block_x4;
  logic [3:0] block_y4;
  logic [3:0] sub_x4;
  logic [3:0] sub_y4;

  assign block_x4 = cx4 + (block[0] ? lunits : 4'd0);
  assign block_y4 = cy4 + (block[1] ? lunits : 4'd0);
  assign sub_x4   = block_x4 + (sub[0] ? lunits >> 1 : 4'd0);
  assign sub_y4   = block_y4 + (sub[1] ? lunits >> 1 : 4'd0);

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAccs; a++) begin
      if (acc_clear[a]) begin
        acc_dist[a] <= '0;
        acc_rate[a] <= '0;
      end
    end
    for (int s = 0; s < ScratchSlots; s++) begin
      if (chroma_clear[s]) begin
        acc_dist[ScratchSlots+s] <= '0;
        acc_rate[ScratchSlots+s] <= '0;
      end
    end
    for (int s = 0; s < ScratchSlots; s++) begin
      if (state == StLumaSetup) luma_cbf[s] <= '0;
      if (chroma_clear[s]) chroma_cbf[s] <= '0;
    end
    if (done_valid) begin
      logic [AccW-1:0] a;
      a = {done.comp != CompY, done.slot};
      acc_dist[a] <= acc_dist[a] + DistW'(done.sse);
      acc_rate[a] <= acc_rate[a] + CostSumW'(done.rate);
      if (done.comp == CompY) luma_cbf[done.slot][done.cbf_idx] <= done.cbf;
      else chroma_cbf[done.slot][done.comp==CompCr][done.cbf_idx] <= done.cbf;
    end
    if (split_copy) begin
      for (int j = 0; j < 4; j++) luma_cbf[0][{block, 2'(j)}] <= luma_cbf[3][{block, 2'(j)}];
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
  logic entry_ready;

  tpz_tree_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .start      (cmp_start),
      .count      (cmp_count),
      .feed       (cmp_feed),
      .entry_ready(entry_ready),
      .entry_dist (entry_dist),
      .entry_rate (entry_rate),
      .best_index (best_index),
      .done       (cmp_done)
  );

  // Most probable modes of the current PU
  logic [2:0][ModeW-1:0] mpm;
  mode_t [3:0] pu_mode;
  mode_t mpm_left;
  mode_t mpm_above;
  logic [2:0][CostSumW-1:0] cand_cost;

  assign pu_x4 = state == StPuStart || state == StPuIssue || state == StPuCmp
      ? cx4 + {3'b000, pu[0]} : cx4;
  assign pu_y4 = state == StPuStart || state == StPuIssue || state == StPuCmp
      ? cy4 + {3'b000, pu[1]} : cy4;
  assign mpm_left = (state != StLumaSetup && pu[0]) ? pu_mode[pu-2'd1] : left_mode;
  assign mpm_above = (state != StLumaSetup && pu[1]) ? pu_mode[pu-2'd2] : above_mode;
  assign mpm = mpm_list(mpm_left, mpm_above);

  // Split flag costs of a 2Nx2N transform tree: every block of size L codes
  // its flag, and sub-blocks code a zero flag unless they are 4x4.
  logic [CostSumW-1:0] flag_unsplit;
  logic [CostSumW-1:0] flag_split;
  logic [CostSumW-1:0] part_cost;

  assign flag_unsplit = cost_of(CostSplitTu0, cost);
  assign flag_split = cost_of(
      CostSplitTu1, cost
  ) + (llog2 > 3'd3 ? cost_of(
      CostSplitTu0, cost
  ) << 2 : '0);
  assign part_cost = clog2 == 3'd3 ? cost_of(CostPart2Nx2N, cost) : '0;

  // Running sum of the first candidate with its chosen forms
  logic [DistW-1:0] sum0_dist;
  logic [CostSumW-1:0] sum0_rate;
  logic [3:0] split_q;

  // Chroma candidates
  logic held_valid;
  logic [1:0] held_slot;
  mode_t chroma_luma;
  logic [3:0] chroma_blocks;
  logic [15:0][3:0] cblk_x4;
  logic [15:0][3:0] cblk_y4;
  logic [15:0][2:0] cblk_log2;
  logic [15:0][3:0] cblk_idx;

  // NxN slots and results
  logic [1:0] slot_a;
  logic [1:0] slot_b;

  // Jobs in flight per accumulator. The chroma and NxN comparisons start as
  // soon as their jobs are issued and take each entry once its jobs are back.
  logic [NumAccs-1:0][3:0] acc_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_pending <= '0;
    end else begin
      for (int a = 0; a < NumAccs; a++) begin
        logic issued;
        logic returned;
        issued   = req_valid && req_ready && AccW'(a) == {req.comp != CompY, req.slot};
        returned = done_valid && AccW'(a) == {done.comp != CompY, done.slot};
        acc_pending[a] <= acc_pending[a] + 4'(issued) - 4'(returned);
      end
    end
  end

  // Comparison entries of each step
  logic [1:0] pu_entry_slot;

  assign pu_entry_slot = cmp_feed == 3'd0 ? slot_a : slot_b;

  always_comb begin
    entry_ready = 1'b1;
    entry_dist  = '0;
    entry_rate  = '0;
    case (state)
      StSplitCmp: begin
        if (cmp_feed == 3'd0) begin
          entry_dist = acc_dist[0];
          entry_rate = acc_rate[0] + flag_unsplit;
        end else begin
          entry_dist = acc_dist[3];
          entry_rate = acc_rate[3] + flag_split;
        end
      end
      StLumaCmp: begin
        if (cmp_feed == 3'd0) begin
          entry_dist = sum0_dist;
          entry_rate = sum0_rate + cand_cost[0] + part_cost;
        end else begin
          entry_dist = acc_dist[cmp_feed[1:0]];
          entry_rate = acc_rate[cmp_feed[1:0]] + (clog2 == 3'd6 ? flag_unsplit << 2 : flag_unsplit)
              + cand_cost[cmp_feed[1:0]] + part_cost;
        end
      end
      StPuCmp: begin
        entry_ready = acc_pending[pu_entry_slot] == '0;
        entry_dist  = acc_dist[pu_entry_slot];
        entry_rate  = acc_rate[pu_entry_slot] + cand_cost[cmp_feed[1:0]];
      end
      StHypCmp: begin
        entry_dist = cmp_feed == 3'd0 ? hyp_2n.distortion : hyp_nxn.distortion;
        entry_rate = cmp_feed == 3'd0 ? hyp_2n.rate : hyp_nxn.rate;
      end
      default: ;
    endcase
  end

  // Job of the current step
  logic [3:0] step_jobs;
  logic [3:0] others;

  assign others = {2'b00, luma_count} - 4'd1;

  req_t step_req;

  always_comb begin
    step_req = '0;
    step_req.chain = 1'b1;
    step_req.cu_x4 = cx4;
    step_req.cu_y4 = cy4;
    step_req.cu_log2 = clog2;
    step_req.trial_src = MapW'(3);
    step_req.trial_x4 = block_x4;
    step_req.trial_y4 = block_y4;
    step_req.trial_log2 = llog2;
    step_jobs = '0;
    case (state)
      StLumaIssue: begin
        // First candidate, other candidates on their slots, then the split trial
        step_jobs = 4'd1 + others + (do_split ? 4'd1 : 4'd0);
        step_req.comp = CompY;
        step_req.x4 = block_x4;
        step_req.y4 = block_y4;
        step_req.log2 = llog2;
        step_req.cbf_idx = {block, 2'b00};
        if (issue_index <= others) begin
          step_req.mode = luma_cand[issue_index[1:0]];
          step_req.slot = issue_index[1:0];
          step_req.src  = MapW'(issue_index);
        end else begin
          step_req.mode = luma_cand[0];
          step_req.slot = 2'd3;
          step_req.src = MapW'(0);
          step_req.trial = 1'b1;
          step_req.x4 = sub_x4;
          step_req.y4 = sub_y4;
          step_req.log2 = llog2 - 3'd1;
          step_req.cbf_idx = {block, sub};
        end
      end
      StPuIssue: begin
        step_jobs = {2'b00, nxn_count[pu]};
        step_req.comp = CompY;
        step_req.x4 = cx4 + {3'b000, pu[0]};
        step_req.y4 = cy4 + {3'b000, pu[1]};
        step_req.log2 = 3'd2;
        step_req.cbf_idx = {2'b00, pu};
        step_req.mode = nxn_cand[pu][issue_index[1:0]];
        step_req.slot = issue_index == 4'd0 ? slot_a : slot_b;
        step_req.src = MapW'(slot_a);
      end
      default: ;
    endcase
  end

  // Chroma sequence
  logic chroma_valid;
  req_t chroma_req;
  logic chroma_take;
  logic chroma_idle;
  logic [1:0] chroma_best_slot;
  logic [2:0] chroma_best_cand;
  logic [DistW-1:0] chroma_best_dist;
  logic [CostSumW-1:0] chroma_best_rate;

  tpz_tree_chroma u_chroma (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .dm_cost    (cost_of(CostChromaDm, cost)),
      .other_cost (cost_of(CostChromaOther, cost)),
      .start      (chroma_go),
      .fallback   (fb),
      .held_valid (held_valid),
      .held_slot  (held_slot),
      .luma_mode  (chroma_luma),
      .cu_x4      (cx4),
      .cu_y4      (cy4),
      .cu_log2    (clog2),
      .blocks     (chroma_blocks),
      .block_x4   (cblk_x4),
      .block_y4   (cblk_y4),
      .block_log2 (cblk_log2),
      .block_idx  (cblk_idx),
      .idle       (chroma_idle),
      .done       (chroma_done),
      .best_slot  (chroma_best_slot),
      .best_dist  (chroma_best_dist),
      .best_rate  (chroma_best_rate),
      .best_cand  (chroma_best_cand),
      .req_valid  (chroma_valid),
      .req        (chroma_req),
      .take       (chroma_take),
      .lanes_idle (lanes_idle),
      .acc_dist   (acc_dist[NumAccs-1:ScratchSlots]),
      .acc_rate   (acc_rate[NumAccs-1:ScratchSlots]),
      .acc_pending(acc_pending[NumAccs-1:ScratchSlots]),
      .clear      (chroma_clear)
  );

  // The luma sequence goes first when both have a job
  logic main_valid;
  logic main_take;

  assign main_valid = (state == StLumaIssue || state == StPuIssue) && issue_index < step_jobs;
  assign req_valid = main_valid || chroma_valid;
  assign req = main_valid ? step_req : chroma_req;
  assign main_take = main_valid && req_ready;
  assign chroma_take = !main_valid && chroma_valid && req_ready;

  // Chroma blocks of a hypothesis, in coding order
  task automatic build_chroma_blocks(input logic [3:0] split_in, input logic nxn);
    logic [3:0] cx;
    logic [3:0] cy;
    logic [3:0] count;
    cx = {1'b0, cx4[3:1]};
    cy = {1'b0, cy4[3:1]};
    count = '0;
    if (clog2 == 3'd3 || nxn) begin
      cblk_x4[0]   <= cx;
      cblk_y4[0]   <= cy;
      cblk_log2[0] <= 3'd2;
      cblk_idx[0]  <= 4'd0;
      count = 4'd1;
    end else begin
      for (int b = 0; b < 4; b++) begin
        if (b == 0 || clog2 == 3'd6) begin
          logic [3:0] bx;
          logic [3:0] by;
          logic [2:0] blog2;
          blog2 = clog2 == 3'd6 ? 3'd4 : clog2 - 3'd1;
          bx = cx + ((b % 2 == 1) ? 4'd4 : 4'd0);
          by = cy + ((b / 2 == 1) ? 4'd4 : 4'd0);
          if (split_in[b]) begin
            for (int j = 0; j < 4; j++) begin
              logic [3:0] half;
              half = 4'd1 << (blog2 - 3'd3);
              cblk_x4[count]   <= bx + ((j % 2 == 1) ? half : 4'd0);
              cblk_y4[count]   <= by + ((j / 2 == 1) ? half : 4'd0);
              cblk_log2[count] <= blog2 - 3'd1;
              cblk_idx[count]  <= 4'(4 * b + j);
              count = count + 4'd1;
            end
          end else begin
            cblk_x4[count]   <= bx;
            cblk_y4[count]   <= by;
            cblk_log2[count] <= blog2;
            cblk_idx[count]  <= 4'(4 * b);
            count = count + 4'd1;
          end
        end
      end
    end
    chroma_blocks <= count;
  endtask

  // The next sub-block of the split trial needs only the result of the one
  // before, so it goes out while the candidates of the block still run.
  logic trial_done;
  logic trial_pending;
  logic trial_back;

  assign trial_done = done_valid && done.comp == CompY && done.slot == 2'd3;
  assign trial_back = trial_done || !trial_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trial_pending <= 1'b0;
    end else if (req_valid && req_ready && req.trial) begin
      trial_pending <= 1'b1;
    end else if (trial_done) begin
      trial_pending <= 1'b0;
    end
  end

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      chroma_go <= 1'b0;
      issue_index <= '0;
      eval_done <= 1'b0;
    end else begin
      eval_done <= 1'b0;
      chroma_go <= 1'b0;
      if (main_take) issue_index <= issue_index + 4'd1;
      case (state)
        StIdle: begin
          if (start) state <= has_2n ? StLumaSetup : StPuStart;
          nxn_phase   <= 1'b0;
          issue_index <= '0;
        end

        // 2Nx2N luma
        StLumaSetup: begin
          for (int k = 0; k < 3; k++) cand_cost[k] <= mode_cost(luma_cand[k], mpm, cost);
          block <= '0;
          sum0_dist <= '0;
          sum0_rate <= '0;
          split_q <= '0;
          nxn_phase <= 1'b0;
          state <= StBlockStart;
        end
        StBlockStart: begin
          sub <= '0;
          issue_index <= '0;
          state <= StLumaIssue;
        end
        StLumaIssue: begin
          if (main_take && issue_index + 4'd1 == step_jobs) state <= StLumaWait;
        end
        StLumaWait: begin
          if (do_split && sub != 2'd3) begin
            if (trial_back) begin
              sub <= sub + 2'd1;
              issue_index <= others + 4'd1;
              state <= StLumaIssue;
            end
          end else if (lanes_idle) begin
            if (do_split) begin
              state <= StSplitCmp;
            end else begin
              state <= StBlockEnd;
            end
          end
        end
        StSplitCmp: begin
          if (cmp_done) begin
            if (best_index == 3'd1) split_q[block] <= 1'b1;
            state <= StBlockEnd;
          end
        end
        StBlockEnd: begin
          if (do_split && split_q[block]) begin
            sum0_dist <= sum0_dist + acc_dist[3];
            sum0_rate <= sum0_rate + acc_rate[3] + flag_split;
          end else begin
            sum0_dist <= sum0_dist + acc_dist[0];
            sum0_rate <= sum0_rate + acc_rate[0] + flag_unsplit;
          end
          if (block + 2'd1 == num_blocks[1:0] || num_blocks == 3'd4 && block == 2'd3) begin
            state <= StLumaCmp;
          end else begin
            block <= block + 2'd1;
            state <= StBlockStart;
          end
        end
        StLumaCmp: begin
          if (cmp_done) begin
            logic [1:0] w;
            w = best_index[1:0];
            hyp_2n.part_nxn  <= 1'b0;
            hyp_2n.luma_slot <= w;
            for (int b = 0; b < 4; b++) begin
              hyp_2n.blk_slot[b] <= (w == 2'd0 && split_q[b]) ? 2'd3 : w;
            end
            hyp_2n.split <= w == 2'd0 ? split_q : 4'd0;
            hyp_2n.luma_cbf <= luma_cbf[w];
            hyp_2n.mode <= {4{luma_cand[w]}};
            hyp_2n.distortion <= w == 2'd0 ? sum0_dist : acc_dist[w];
            hyp_2n.rate <= w == 2'd0 ? sum0_rate + cand_cost[0] + part_cost
                : acc_rate[w] + (clog2 == 3'd6 ? flag_unsplit << 2 : flag_unsplit) + cand_cost[w] + part_cost;
            chroma_luma <= luma_cand[w];
            build_chroma_blocks(w == 2'd0 ? split_q : 4'd0, 1'b0);
            held_valid <= 1'b0;
            chroma_go <= 1'b1;
            chroma_nxn <= 1'b0;
            state <= do_nxn ? StPuStart : StChromaRun;
          end
        end
        StChromaRun: begin
          if (chroma_done) state <= chroma_nxn && do_2n ? StHypCmp : StResult;
        end

        // NxN, PU by PU
        StPuStart: begin
          if (!nxn_phase) begin
            logic [1:0] first;
            logic [1:0] second;
            first  = (do_2n && hyp_2n.luma_slot == 2'd0) ? 2'd1 : 2'd0;
            second = first + 2'd1;
            if (do_2n && hyp_2n.luma_slot == second) second = second + 2'd1;
            slot_a <= first;
            slot_b <= second;
            pu <= '0;
            nxn_phase <= 1'b1;
            hyp_nxn <= '0;
            hyp_nxn.part_nxn <= 1'b1;
          end else begin
            issue_index <= '0;
            state <= StPuIssue;
          end
        end
        StPuIssue: begin
          if (issue_index == '0) begin
            for (int k = 0; k < 3; k++) cand_cost[k] <= mode_cost(nxn_cand[pu][k], mpm, cost);
          end
          if (main_take && issue_index + 4'd1 == step_jobs) state <= StPuCmp;
        end
        StPuCmp: begin
          if (cmp_done) begin
            logic win_b;
            win_b = best_index == 3'd1;
            pu_mode[pu] <= nxn_cand[pu][best_index[1:0]];
            hyp_nxn.mode[pu] <= nxn_cand[pu][best_index[1:0]];
            hyp_nxn.blk_slot[pu] <= win_b ? slot_b : slot_a;
            hyp_nxn.luma_cbf[{2'b00, pu}] <= luma_cbf[win_b?slot_b : slot_a][{2'b00, pu}];
            hyp_nxn.distortion <= hyp_nxn.distortion + acc_dist[win_b?slot_b : slot_a];
            hyp_nxn.rate <= hyp_nxn.rate + acc_rate[win_b ? slot_b : slot_a] + cand_cost[best_index[1:0]];
            if (pu == 2'd3) begin
              hyp_nxn.luma_slot <= slot_a;
              state <= StPuDone;
            end else begin
              pu <= pu + 2'd1;
              issue_index <= '0;
              state <= StPuIssue;
            end
          end
        end

        // The NxN chroma waits for the 2Nx2N chroma, whose winner it holds
        StPuDone: begin
          if (chroma_idle && !chroma_go) begin
            chroma_luma <= pu_mode[0];
            build_chroma_blocks(4'd0, 1'b1);
            held_valid <= do_2n;
            held_slot <= hyp_2n.chroma_slot;
            chroma_go <= 1'b1;
            chroma_nxn <= 1'b1;
            state <= StChromaRun;
          end
        end

        StHypCmp: begin
          if (cmp_done) state <= StResult;
        end
        StResult: begin
          eval_done <= 1'b1;
          state <= StHold;
        end
        StHold: begin
          if (fin_start) begin
            state <= StFin;
          end else if (start) begin
            state <= has_2n ? StLumaSetup : StPuStart;
            nxn_phase <= 1'b0;
            issue_index <= '0;
          end
        end

        StFin: begin
          if (fin_done) state <= StIdle;
        end
        default: state <= StIdle;
      endcase

      // Chroma winner into its hypothesis
      if (chroma_done) begin
        if (!chroma_nxn) begin
          hyp_2n.chroma_slot <= chroma_best_slot;
          hyp_2n.chroma_cbf <= chroma_cbf[chroma_best_slot];
          hyp_2n.chroma_idx <= chroma_best_cand;
          hyp_2n.distortion <= hyp_2n.distortion + chroma_best_dist;
          hyp_2n.rate <= hyp_2n.rate + chroma_best_rate;
        end else begin
          hyp_nxn.chroma_slot <= chroma_best_slot;
          hyp_nxn.chroma_cbf <= chroma_cbf[chroma_best_slot];
          hyp_nxn.chroma_idx <= chroma_best_cand;
          hyp_nxn.distortion <= hyp_nxn.distortion + chroma_best_dist;
          hyp_nxn.rate <= hyp_nxn.rate + chroma_best_rate + cost_of(CostPartNxN, cost);
        end
      end
    end
  end

  // Per-state strobes
  always_comb begin
    acc_clear  = '0;
    cmp_start  = 1'b0;
    cmp_count  = '0;
    split_copy = 1'b0;
    case (state)
      StLumaSetup: acc_clear = 8'h0f;
      StBlockStart: begin
        acc_clear[0] = 1'b1;
        acc_clear[3] = 1'b1;
      end
      StLumaWait: begin
        if (lanes_idle && do_split) begin
          if (sub == 2'd3) cmp_start = 1'b1;
        end
      end
      StBlockEnd: begin
        if (block + 2'd1 == num_blocks[1:0] || num_blocks == 3'd4 && block == 2'd3)
          cmp_start = 1'b1;
      end
      StPuIssue: begin
        if (issue_index == '0) begin
          acc_clear[{1'b0, slot_a}] = 1'b1;
          acc_clear[{1'b0, slot_b}] = 1'b1;
        end
        if (main_take && issue_index + 4'd1 == step_jobs) cmp_start = 1'b1;
      end
      StChromaRun: begin
        if (chroma_done && chroma_nxn && do_2n) cmp_start = 1'b1;
      end
      StSplitCmp: begin
        if (cmp_done && best_index == 3'd1) split_copy = 1'b1;
      end
      default: ;
    endcase
    case (state)
      StSplitCmp: cmp_count = 3'd2;
      StLumaCmp: cmp_count = {1'b0, luma_count};
      StPuCmp: cmp_count = {1'b0, nxn_count[pu]};
      StHypCmp: cmp_count = 3'd2;
      default: ;
    endcase
  end

  assign hyp_dist = final_hyp.distortion;
  assign hyp_rate = final_hyp.rate;

  always_ff @(posedge clk) begin
    if (state == StResult)
      final_hyp <= (do_nxn && (!do_2n || best_index == 3'd1)) ? hyp_nxn : hyp_2n;
  end

  logic fin_copy_valid;
  comp_e fin_copy_comp;
  logic [MapW-1:0] fin_copy_from;
  logic [3:0] fin_copy_x4;
  logic [3:0] fin_copy_y4;
  logic [2:0] fin_copy_log2;

  // Map copies: the split trial into the first candidate's map, the NxN
  // winner of a PU into the chain map, and the winner into the final map.
  always_comb begin
    copy_valid = 1'b0;
    copy_from = '0;
    copy_to = FinalMap;
    copy_comp = CompY;
    copy_x4 = block_x4;
    copy_y4 = block_y4;
    copy_log2 = llog2;
    if (split_copy) begin
      copy_valid = 1'b1;
      copy_from = MapW'(3);
      copy_to = MapW'(0);
    end else if (state == StPuCmp && cmp_done && best_index == 3'd1) begin
      copy_valid = 1'b1;
      copy_from = MapW'(slot_b);
      copy_to = MapW'(slot_a);
      copy_x4 = cx4 + {3'b000, pu[0]};
      copy_y4 = cy4 + {3'b000, pu[1]};
      copy_log2 = 3'd2;
    end else if (fin_copy_valid) begin
      copy_valid = 1'b1;
      copy_comp = fin_copy_comp;
      copy_from = fin_copy_from;
      copy_x4 = fin_copy_x4;
      copy_y4 = fin_copy_y4;
      copy_log2 = fin_copy_log2;
    end
  end

  // Finalize of the kept CU
  tpz_tree_fin u_fin (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state == StHold && fin_start),
      .hyp             (final_hyp),
      .cu_x4           (cx4),
      .cu_y4           (cy4),
      .cu_log2         (clog2),
      .fs_half         (fs_half),
      .dl_addr         (fin_dl_addr),
      .split_count     (fin_split_count),
      .split_bits      (fin_split_bits),
      .done            (fin_done),
      .dl_next         (fin_dl_next),
      .copy_valid      (fin_copy_valid),
      .copy_comp       (fin_copy_comp),
      .copy_from       (fin_copy_from),
      .copy_x4         (fin_copy_x4),
      .copy_y4         (fin_copy_y4),
      .copy_log2       (fin_copy_log2),
      .fill_valid      (fill_valid),
      .fill_log2       (fill_log2),
      .fill_mode       (fill_mode),
      .commit_req_valid(commit_req_valid),
      .commit_req_lane (commit_req_lane),
      .commit_req      (commit_req),
      .commit_req_ready(commit_req_ready),
      .dl_wr_en        (dl_wr_en),
      .dl_wr_addr      (dl_wr_addr),
      .dl_wr_data      (dl_wr_data)
  );

endmodule
