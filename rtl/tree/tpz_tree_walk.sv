// CU quadtree walk of one CTU with a per-depth stack, in post-order.
// On entering a CU we read the guard, its candidate entries and add its
// nominal cost, exactly as the pre-order walk would. Its children are decided
// first, then its unsplit hypotheses are evaluated, and the split decision
// either keeps the children or finalizes the unsplit winner over them. The
// walk goes on while a finalize writes its decision list, and a CU entered
// meanwhile takes its list address when that finalize is done.
module tpz_tree_walk
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned NomW = 20
) (
    input logic clk,
    input logic rst_n,

    input logic       start,
    input logic [5:0] luma_cols4,
    input logic [5:0] luma_rows4,
    input logic       cand_half,

    // Settings of the picture
    input logic  [    DepthW-1:0] depth_min,
    input logic  [    DepthW-1:0] depth_max,
    input logic                   tu_split,
    input logic  [    GuardW-1:0] guard_split,
    input logic  [    GuardW-1:0] guard_fallback,
    input logic  [LambdaRdoW+3:0] lambda,
    input cost_t                  split_cost0,
    input cost_t                  split_cost1,

    tpz_cand_rd_if.reader cand_rd,

    // Evaluation of unsplit hypotheses
    output logic                 eval_start,
    input  logic                 eval_ready,
    output logic  [         3:0] eval_x4,
    output logic  [         3:0] eval_y4,
    output logic  [         2:0] eval_log2,
    output logic                 eval_2n,
    output logic                 eval_nxn,
    output logic                 eval_tu,
    output logic                 eval_fallback,
    output cand_t                eval_cand,
    output cand_t [         3:0] eval_cand_nxn,
    input  logic                 eval_done,
    input  logic  [   DistW-1:0] hyp_dist,
    input  logic  [CostSumW-1:0] hyp_rate,

    output logic               fin_start,
    input  logic               fin_busy,
    output logic [DlAddrW-1:0] fin_dl_addr,
    output logic [        2:0] fin_split_count,
    output logic [        3:0] fin_split_bits,
    input  logic               fin_done,
    input  logic [DlAddrW-1:0] fin_dl_next,

    // CTU result
    output logic                done,
    output logic [ DlAddrW-1:0] dl_count,
    output logic [   DistW-1:0] ctu_dist,
    output logic [CostSumW-1:0] ctu_rate,
    output logic [NominalW-1:0] nominal,
    output logic                split_hit,
    output logic                fallback_hit
);

  localparam int unsigned NumFrames = 4;
  localparam logic [NomW-1:0] DecisionCost = NomW'(4);

  typedef enum logic [3:0] {
    StIdle,
    StEnter,
    StReadWait,
    StCost,
    StPost,
    StEval,
    StJudge,
    StDecide,
    StReturn,
    StRelease
  } state_e;

  typedef struct packed {
    logic [3:0] x4;
    logic [3:0] y4;
    logic [1:0] child;
    logic has_2n;
    logic has_nxn;
    logic explore;
    logic fallback;
    logic tu;
    logic coded;
    cand_t cand;
    logic [2:0] pend_count;
    logic [3:0] pend_bits;
    logic [DlAddrW-1:0] dl_start;
    logic [DistW-1:0] split_dist;
    logic [CostSumW-1:0] split_rate;
  } frame_t;

  state_e state;
  frame_t frame[NumFrames];
  logic [1:0] depth;
  // The current frame's child index is read through its children's parent
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  cand_t [3:0] nxn_cand;
  logic [2:0] read_index;
  logic [NomW-1:0] nom;
  logic [2:0] pend_count;
  logic [3:0] pend_bits;
  logic [DlAddrW-1:0] dl_ptr;
  logic [DlAddrW-1:0] dl_now;
  logic [NumFrames-1:0] dl_stale;
  logic fin_open;
  logic eval_pending;
  logic [DistW-1:0] ret_dist;
  logic [CostSumW-1:0] ret_rate;

  assign cur = frame[depth];

  // Decision list address once the running finalize is done
  assign fin_open = fin_start || (fin_busy && !fin_done);
  assign dl_now = fin_done ? fin_dl_next : dl_ptr;
  assign eval_start = eval_pending && eval_ready;

  // Chain cost of one dependent block
  function automatic logic [NomW-1:0] chain(input logic [2:0] log2);
    case (log2)
      3'd2: return NomW'(9);
      3'd3: return NomW'(30);
      3'd4: return NomW'(66);
      default: return NomW'(212);
    endcase
  endfunction

  function automatic logic [7:0] zscan(input logic [3:0] ux, input logic [3:0] uy);
    return {uy[3], ux[3], uy[2], ux[2], uy[1], ux[1], uy[0], ux[0]};
  endfunction

  // Geometry of the CU being entered
  logic [2:0] enter_log2;
  logic [4:0] enter_units;
  logic enter_inside;
  logic enter_outside;
  logic guard_split_now;
  logic guard_fallback_now;

  assign enter_log2 = 3'd6 - {1'b0, depth};
  assign enter_units = 5'd16 >> depth;
  assign enter_inside = {2'b00, cur.x4} + {1'b0, enter_units} <= luma_cols4
      && {2'b00, cur.y4} + {1'b0, enter_units} <= luma_rows4;
  assign enter_outside = {2'b00, cur.x4} >= luma_cols4 || {2'b00, cur.y4} >= luma_rows4;
  assign guard_split_now = nom >= NomW'(guard_split);
  assign guard_fallback_now = nom >= NomW'(guard_fallback);

  // Hypotheses of the CU being entered. The fallback drops NxN beside 2Nx2N.
  logic enter_2n;
  logic enter_nxn;

  assign enter_2n = enter_inside && 3'(depth) >= depth_min;
  assign enter_nxn = enter_inside && depth == 2'd3 && depth_max == 3'd4
      && !(guard_fallback_now && enter_2n);

  // Candidate reads: the 2Nx2N PU, then the four NxN PUs, one a cycle from
  // the entry cycle on
  logic [PuIdxW-1:0] read_pu;
  logic [2:0] fetch_index;
  logic read_en;
  logic read_last;

  assign read_last = read_index == (cur.has_nxn ? 3'd4 : 3'd0) || (!cur.has_2n && read_index == 3'd4);
  assign read_en = (state == StEnter && !enter_outside && (enter_2n || enter_nxn))
      || (state == StReadWait && !read_last);
  assign fetch_index = state == StReadWait ? read_index + 3'd1
      : state == StEnter ? (enter_2n ? 3'd0 : 3'd1) : read_index;

  always_comb begin
    logic [7:0] z;
    logic [1:0] pu_index;
    pu_index = '0;
    if (fetch_index == 3'd0) begin
      z = zscan(cur.x4, cur.y4);
      case (depth)
        2'd0: read_pu = PuIdxW'(0);
        2'd1: read_pu = PuIdxW'(1) + PuIdxW'(z >> 6);
        2'd2: read_pu = PuIdxW'(5) + PuIdxW'(z >> 4);
        default: read_pu = PuIdxW'(21) + PuIdxW'(z >> 2);
      endcase
    end else begin
      pu_index = 2'(fetch_index - 3'd1);
      z = zscan(cur.x4 + {3'b000, pu_index[0]}, cur.y4 + {3'b000, pu_index[1]});
      read_pu = PuIdxW'(85) + PuIdxW'(z);
    end
  end

  assign cand_rd.en = read_en;
  assign cand_rd.half = cand_half;
  assign cand_rd.pu = read_pu;
  assign cand_rd.release_valid = state == StRelease;

  // Nominal cost of the unsplit hypotheses on entry
  logic [NomW-1:0] entry_cost;

  function automatic logic [NomW-1:0] max_cost(input logic [NomW-1:0] a, input logic [NomW-1:0] b);
    return a > b ? a : b;
  endfunction

  always_comb begin
    logic [2:0] l;
    logic [2:0] chroma_log2;
    logic [NomW-1:0] blocks;
    logic [NomW-1:0] chains;
    logic [NomW-1:0] beats;
    l = enter_log2 == 3'd6 ? 3'd5 : enter_log2;
    blocks = enter_log2 == 3'd6 ? NomW'(4) : NomW'(1);
    chroma_log2 = l == 3'd3 ? 3'd2 : l - 3'd1;
    chains = blocks;
    if (cur.tu && l >= 3'd4) begin
      chroma_log2 = l - 3'd2;
      chains = blocks << 2;
    end
    beats = NomW'(1) << (2 * (chroma_log2 - 3'd2));
    entry_cost = '0;
    if (cur.has_2n) begin
      if (cur.fallback) begin
        entry_cost = blocks * chain(l) + DecisionCost + blocks * chain(chroma_log2) + DecisionCost;
      end else begin
        entry_cost = blocks * max_cost(chain(l), cur.tu ? chain(l - 3'd1) << 2 : '0) +
            DecisionCost + chains * max_cost(chain(chroma_log2), NomW'(5) * beats) + DecisionCost;
      end
    end
    if (cur.has_nxn) begin
      entry_cost = entry_cost + ((chain(3'd2) + DecisionCost) << 2) + chain(3'd2) + DecisionCost;
    end
  end

  // Split decision
  logic [JW-1:0] j_unsplit;
  logic [JW-1:0] j_split;
  logic hyp_any;

  assign hyp_any = cur.has_2n || cur.has_nxn;

  logic judge_start;
  logic unsplit_valid;
  logic split_valid;

  assign judge_start = state == StEval && eval_done;

  tpz_tree_rdcost u_unsplit_cost (
      .clk      (clk),
      .rst_n    (rst_n),
      .lambda   (lambda),
      .in_valid (judge_start),
      .in_dist  (hyp_dist),
      .in_rate  (hyp_rate + CostSumW'(split_cost0)),
      .out_valid(unsplit_valid),
      .out_j    (j_unsplit)
  );

  tpz_tree_rdcost u_split_cost (
      .clk      (clk),
      .rst_n    (rst_n),
      .lambda   (lambda),
      .in_valid (judge_start),
      .in_dist  (cur.split_dist),
      .in_rate  (cur.split_rate + CostSumW'(split_cost1)),
      .out_valid(split_valid),
      .out_j    (j_split)
  );

  // Walk
  logic keep_unsplit;

  assign keep_unsplit = !cur.explore || j_unsplit <= j_split;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      depth <= '0;
      done <= 1'b0;
      eval_pending <= 1'b0;
      fin_start <= 1'b0;
      dl_stale <= '0;
    end else begin
      done <= 1'b0;
      fin_start <= 1'b0;
      if (eval_start) eval_pending <= 1'b0;
      if (fin_done) begin
        dl_ptr <= fin_dl_next;
        for (int d = 0; d < NumFrames; d++) begin
          if (dl_stale[d]) frame[d].dl_start <= fin_dl_next;
        end
        dl_stale <= '0;
      end
      case (state)
        StIdle: begin
          if (start) begin
            depth <= '0;
            frame[0] <= '0;
            nom <= '0;
            split_hit <= 1'b0;
            fallback_hit <= 1'b0;
            pend_count <= '0;
            pend_bits <= '0;
            dl_ptr <= '0;
            state <= StEnter;
          end
        end

        StEnter: begin
          if (enter_outside) begin
            ret_dist <= '0;
            ret_rate <= '0;
            state <= StReturn;
          end else begin
            logic explore;
            explore = !enter_inside || (depth != 2'd3 && 3'(depth) < depth_max);
            if (guard_split_now) split_hit <= 1'b1;
            if (guard_fallback_now) fallback_hit <= 1'b1;
            if (guard_fallback_now && (enter_2n || enter_nxn)) explore = 1'b0;
            frame[depth].has_2n <= enter_2n;
            frame[depth].has_nxn <= enter_nxn;
            frame[depth].explore <= explore;
            frame[depth].fallback <= guard_fallback_now;
            frame[depth].tu <= tu_split && !guard_split_now && !guard_fallback_now && !enter_nxn;
            frame[depth].coded <= enter_inside && depth != 2'd3;
            frame[depth].pend_count <= pend_count;
            frame[depth].pend_bits <= pend_bits;
            frame[depth].dl_start <= dl_now;
            dl_stale[depth] <= fin_open && !fin_done;
            frame[depth].split_dist <= '0;
            frame[depth].split_rate <= '0;
            frame[depth].cand <= '0;
            read_index <= enter_2n ? 3'd0 : 3'd1;
            state <= (enter_2n || enter_nxn) ? StReadWait : StCost;
          end
        end

        StReadWait: begin
          if (read_index == 3'd0) frame[depth].cand <= cand_rd.rdata;
          else nxn_cand[read_index[1:0]-2'd1] <= cand_rd.rdata;
          if (read_last) state <= StCost;
          else read_index <= read_index + 3'd1;
        end

        StCost: begin
          nom <= nom + entry_cost;
          if (cur.explore) begin
            if (cur.coded) begin
              pend_bits[pend_count[1:0]] <= 1'b1;
              pend_count <= pend_count + 3'd1;
            end
            frame[depth+2'd1] <= '0;
            frame[depth+2'd1].x4 <= cur.x4;
            frame[depth+2'd1].y4 <= cur.y4;
            depth <= depth + 2'd1;
            state <= StEnter;
          end else begin
            state <= StEval;
            eval_pending <= 1'b1;
          end
        end

        StPost: begin
          if (hyp_any) begin
            nom <= nom + DecisionCost;
            eval_pending <= 1'b1;
            state <= StEval;
          end else begin
            ret_dist <= cur.split_dist;
            ret_rate <= cur.split_rate + (cur.coded ? CostSumW'(split_cost1) : '0);
            state <= StReturn;
          end
        end

        // A CU that explores no split is kept without waiting for J
        StEval: begin
          if (eval_done) begin
            if (cur.explore || fin_open) begin
              state <= cur.explore ? StJudge : StDecide;
            end else begin
              ret_dist <= hyp_dist;
              ret_rate <= hyp_rate + (cur.coded ? CostSumW'(split_cost0) : '0);
              fin_start <= 1'b1;
              pend_count <= '0;
              pend_bits <= '0;
              state <= StReturn;
            end
          end
        end
        StJudge: begin
          if (unsplit_valid && split_valid) state <= StDecide;
        end
        StDecide: begin
          if (keep_unsplit) begin
            if (!fin_open) begin
              ret_dist <= hyp_dist;
              ret_rate <= hyp_rate + (cur.coded ? CostSumW'(split_cost0) : '0);
              fin_start <= 1'b1;
              pend_count <= '0;
              pend_bits <= '0;
              state <= StReturn;
            end
          end else begin
            ret_dist <= cur.split_dist;
            ret_rate <= cur.split_rate + CostSumW'(split_cost1);
            state <= StReturn;
          end
        end
        StReturn: begin
          if (depth == 2'd0) begin
            if (!fin_open) begin
              ctu_dist <= ret_dist;
              ctu_rate <= ret_rate;
              dl_count <= dl_now;
              state <= StRelease;
            end
          end else begin
            logic [1:0] parent;
            logic [3:0] half;
            parent = depth - 2'd1;
            half   = 4'd8 >> parent;
            frame[parent].split_dist <= frame[parent].split_dist + ret_dist;
            frame[parent].split_rate <= frame[parent].split_rate + ret_rate;
            if (frame[parent].child == 2'd3) begin
              depth <= parent;
              state <= StPost;
            end else begin
              frame[parent].child <= frame[parent].child + 2'd1;
              frame[depth] <= '0;
              frame[depth].x4 <= frame[parent].x4 + ((frame[parent].child == 2'd0 || frame[parent].child == 2'd2) ? half : 4'd0);
              frame[depth].y4 <= frame[parent].y4 + (frame[parent].child != 2'd0 ? half : 4'd0);
              state <= StEnter;
            end
          end
        end

        StRelease: begin
          done  <= 1'b1;
          state <= StIdle;
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Split flags in front of the record of a finalized CU
  always_comb begin
    fin_split_count = cur.pend_count + (cur.coded ? 3'd1 : 3'd0);
    fin_split_bits  = cur.pend_bits;
  end

  assign fin_dl_addr = cur.dl_start;

  assign eval_x4 = cur.x4;
  assign eval_y4 = cur.y4;
  assign eval_log2 = 3'd6 - {1'b0, depth};
  assign eval_2n = cur.has_2n;
  assign eval_nxn = cur.has_nxn;
  assign eval_tu = cur.tu;
  assign eval_fallback = cur.fallback;
  assign eval_cand = cur.cand;
  assign eval_cand_nxn = nxn_cand;

  assign nominal = nom > NomW'(16'hffff) ? 16'hffff : nom[NominalW-1:0];

endmodule
