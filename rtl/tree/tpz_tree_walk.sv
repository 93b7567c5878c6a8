// CU quadtree walk of one CTU with a per-depth stack, in post-order.
// On entering a CU we admit its work against the guard limits with the
// reserve of the rest of the CTU and its rough split choice, read its
// candidate entries and count its nominal cost, exactly as the pre-order walk
// would. Its children are decided first, then its unsplit hypotheses are
// evaluated, and the split decision either keeps the children or finalizes
// the unsplit winner over them. A CU that explores no split is handed to the
// evaluation and kept by a record of its own, so the walk enters the next CU
// while it is still evaluated. A CU entered before the finalize ahead of it is
// done takes its list address then.
module tpz_tree_walk
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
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
    logic beside;
    nom_t rest_chain;
    nom_t rest_beats;
    nom_t remain_chain;
    nom_t remain_beats;
    nom_t rsum_chain;
    nom_t rsum_beats;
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
  nom_t nom;
  nom_t beats;
  nom_t side_mark;
  logic side_open;
  nom_t add_chain;
  nom_t add_beats;
  nom_t side_chain;
  logic [2:0] pend_count;
  logic [3:0] pend_bits;
  logic [DlAddrW-1:0] dl_ptr;
  logic [DlAddrW-1:0] dl_now;
  logic [NumFrames-1:0] dl_stale;
  logic fin_open;
  logic fin_open_q;
  logic fin_next;
  logic eval_pending;
  logic ret_add;

  // Leaf handed to the evaluation, kept once its hypotheses are decided
  logic rec_valid;
  logic rec_decided;
  logic [1:0] rec_parent;
  logic rec_coded;
  logic [2:0] rec_pend_count;
  logic [3:0] rec_pend_bits;
  logic [DlAddrW-1:0] rec_dl_start;
  logic rec_dl_stale;
  logic rec_keep;
  logic leaf_handover;
  logic [DistW-1:0] ret_dist;
  logic [CostSumW-1:0] ret_rate;

  assign cur = frame[depth];

  // Decision list address once the running finalize is done
  assign fin_open_q = fin_next || (fin_busy && !fin_done);
  assign fin_open = fin_open_q || rec_keep;
  assign fin_start = fin_next || rec_keep;
  assign dl_now = fin_done ? fin_dl_next : dl_ptr;
  assign eval_start = eval_pending && eval_ready && (!rec_valid || rec_keep);

  // A CU whose hypotheses were decided while its finalize had to wait
  assign rec_keep = rec_valid && (eval_done || rec_decided) && !fin_open_q;
  assign leaf_handover = state == StEval && eval_start && !cur.explore && depth != 2'd0;

  function automatic logic [7:0] zscan(input logic [3:0] ux, input logic [3:0] uy);
    return {uy[3], ux[3], uy[2], ux[2], uy[1], ux[1], uy[0], ux[0]};
  endfunction

  // Geometry of the CU being entered
  logic [4:0] enter_units;
  logic enter_inside;
  logic enter_outside;
  logic entering;

  assign enter_units = 5'd16 >> depth;
  assign enter_inside = {2'b00, cur.x4} + {1'b0, enter_units} <= luma_cols4
      && {2'b00, cur.y4} + {1'b0, enter_units} <= luma_rows4;
  assign enter_outside = {2'b00, cur.x4} >= luma_cols4 || {2'b00, cur.y4} >= luma_rows4;
  assign entering = state == StEnter && !enter_outside;

  // Hypotheses of the CU being entered. The fallback drops NxN beside 2Nx2N.
  logic enter_2n;
  logic enter_nxn_any;
  logic enter_nxn;
  logic enter_hyp;
  logic enter_may_split;
  logic enter_explore;
  logic enter_side;
  logic narrow_ok;
  logic narrow_unsplit;
  logic split_alone;
  logic fallback_now;
  logic split_try;
  logic split_now;

  assign enter_2n = enter_inside && 3'(depth) >= depth_min;
  assign enter_nxn_any = enter_inside && depth == 2'd3 && depth_max == 3'd4;
  assign enter_nxn = enter_nxn_any && !(fallback_now && enter_2n);
  assign enter_hyp = enter_2n || enter_nxn_any;
  assign enter_may_split = !enter_inside || (depth != 2'd3 && 3'(depth) < depth_max);
  assign enter_explore = enter_may_split && !narrow_unsplit;
  assign enter_side = enter_hyp && enter_explore && !side_open;
  assign split_try = tu_split && enter_2n && !enter_nxn_any && !split_alone;

  // Rough split choice, read with the CU's 2Nx2N entry in the cycle before
  // entry. A CU narrowed to its split takes its split alone and is walked like
  // a CU without a hypothesis. It needs no admission, because its reserve is
  // already its children's.
  assign narrow_ok = enter_2n && enter_may_split;
  assign narrow_unsplit = narrow_ok && cand_rd.narrow == NarrowUnsplit;
  assign split_alone = narrow_ok && cand_rd.narrow == NarrowSplit;

  // Reserves of the next CU and of its children, registered on the way into it
  logic [3:0] next_x4;
  logic [3:0] next_y4;
  logic [1:0] next_depth;
  nom_t enter_res_chain;
  nom_t enter_res_beats;
  nom_t kids_chain;

  tpz_tree_reserve u_reserve (
      .clk           (clk),
      .x4            (next_x4),
      .y4            (next_y4),
      .depth         (next_depth),
      .luma_cols4    (luma_cols4),
      .luma_rows4    (luma_rows4),
      .depth_min     (depth_min),
      .narrowed_split(cand_rd.narrowed_split),
      .chain         (enter_res_chain),
      .beats         (enter_res_beats),
      .kids_chain    (kids_chain)
  );

  // Admission on entry. The rest of the CTU after this CU is what its parent
  // still holds in reserve less the CU's own reserve.
  nom_t rest_chain;
  nom_t rest_beats;
  nom_t full_chain;
  nom_t full_beats;
  nom_t split_chain;
  nom_t split_beats;
  nom_t fb_chain;
  nom_t fb_beats;
  nom_t kids_beats;

  assign rest_chain = depth == 2'd0 ? '0 : frame[depth-2'd1].remain_chain - enter_res_chain;
  assign rest_beats = depth == 2'd0 ? '0 : frame[depth-2'd1].remain_beats - enter_res_beats;

  always_comb begin
    full_chain  = FullChain[depth];
    full_beats  = FullBeats[depth];
    split_chain = FullChainSplit[depth];
    split_beats = FullBeatsSplit[depth];
    fb_chain    = FallbackChain[depth];
    fb_beats    = FallbackBeats[depth];
    if (enter_nxn_any) begin
      full_chain  = enter_2n ? BothChain : NxnChain;
      full_beats  = enter_2n ? BothBeats : NxnBeats;
      split_chain = full_chain;
      split_beats = full_beats;
      if (!enter_2n) begin
        fb_chain = NxnFallbackChain;
        fb_beats = NxnFallbackBeats;
      end
    end
    kids_beats = depth == 2'd3 ? '0 : FallbackBeats[depth+2'd1] << 2;
  end

  function automatic logic admit(input nom_t now_chain, input nom_t now_beats, input nom_t chain,
                                 input nom_t beats_cost, input nom_t kids_c, input nom_t kids_b,
                                 input logic explore, input logic side, input nom_t left_chain,
                                 input nom_t left_beats, input logic [GuardW-1:0] limit);
    nom_t total_chain;
    nom_t total_beats;
    total_chain = chain;
    total_beats = beats_cost;
    if (explore) begin
      total_chain = (side ? (chain > kids_c ? chain : kids_c) : chain + kids_c) + DecisionCost;
      total_beats = beats_cost + kids_b;
    end
    return now_chain + total_chain + left_chain <= NomW'(limit)
        && now_beats + total_beats + left_beats <= NomW'({limit, 1'b0});
  endfunction

  assign fallback_now = enter_hyp && !split_alone && !admit(
      nom,
      beats,
      full_chain,
      full_beats,
      kids_chain,
      kids_beats,
      enter_explore,
      enter_side,
      rest_chain,
      rest_beats,
      guard_fallback
  );
  assign split_now = admit(
      nom,
      beats,
      split_chain,
      split_beats,
      kids_chain,
      kids_beats,
      enter_explore,
      enter_side,
      rest_chain,
      rest_beats,
      guard_split
  );

  // Candidate reads: the 2Nx2N PU, then the four NxN PUs, one a cycle from
  // the entry cycle on. The 2Nx2N PU of a CU above 8x8 is read once more in
  // the cycle before entry for its rough split choice.
  logic [PuIdxW-1:0] read_pu;
  logic [2:0] fetch_index;
  logic read_en;
  logic read_last;
  logic pre_read;
  logic [3:0] read_x4;
  logic [3:0] read_y4;
  logic [1:0] read_depth;

  always_comb begin
    case (state)
      StIdle:   pre_read = start;
      StCost:   pre_read = cur.explore;
      StReturn: pre_read = depth != 2'd0 && frame[depth-2'd1].child != 2'd3;
      default:  pre_read = 1'b0;
    endcase
    pre_read &= next_depth != 2'd3;
  end

  assign read_x4 = pre_read ? next_x4 : cur.x4;
  assign read_y4 = pre_read ? next_y4 : cur.y4;
  assign read_depth = pre_read ? next_depth : depth;

  assign read_last = read_index == (cur.has_nxn ? 3'd4 : 3'd0) || (!cur.has_2n && read_index == 3'd4);
  assign read_en = pre_read || (entering && enter_hyp) || (state == StReadWait && !read_last);
  assign fetch_index = pre_read ? 3'd0 : state == StReadWait ? read_index + 3'd1
      : state == StEnter ? (enter_2n ? 3'd0 : 3'd1) : read_index;

  always_comb begin
    logic [7:0] z;
    logic [1:0] pu_index;
    pu_index = '0;
    if (fetch_index == 3'd0) begin
      z = zscan(read_x4, read_y4);
      case (read_depth)
        2'd0: read_pu = PuIdxW'(0);
        2'd1: read_pu = PuIdxW'(1) + PuIdxW'(z >> 6);
        2'd2: read_pu = PuIdxW'(5) + PuIdxW'(z >> 4);
        default: read_pu = PuIdxW'(21) + PuIdxW'(z >> 2);
      endcase
    end else begin
      pu_index = 2'(fetch_index - 3'd1);
      z = zscan(read_x4 + {3'b000, pu_index[0]}, read_y4 + {3'b000, pu_index[1]});
      read_pu = PuIdxW'(85) + PuIdxW'(z);
    end
  end

  assign cand_rd.en = read_en;
  assign cand_rd.half = cand_half;
  assign cand_rd.pu = read_pu;
  assign cand_rd.release_valid = state == StRelease;

  // Split decision
  logic [JW-1:0] j_unsplit;
  logic [JW-1:0] j_split;
  logic hyp_any;

  assign hyp_any = cur.has_2n || cur.has_nxn;

  logic judge_start;
  logic unsplit_valid;
  logic split_valid;

  assign judge_start = state == StEval && eval_done && !rec_valid;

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
  logic [3:0] child_x4;
  logic [3:0] child_y4;

  assign keep_unsplit = !cur.explore || j_unsplit <= j_split;

  // Next child of the parent
  always_comb begin
    logic [1:0] parent;
    logic [3:0] half;
    parent = depth - 2'd1;
    half = 4'd8 >> parent;
    child_x4 = frame[parent].x4 + ((frame[parent].child == 2'd0 || frame[parent].child == 2'd2) ? half : 4'd0);
    child_y4 = frame[parent].y4 + (frame[parent].child != 2'd0 ? half : 4'd0);
  end

  always_comb begin
    next_x4 = cur.x4;
    next_y4 = cur.y4;
    next_depth = depth + 2'd1;
    if (state == StIdle) begin
      next_x4 = '0;
      next_y4 = '0;
      next_depth = '0;
    end else if (state == StReturn) begin
      next_x4 = child_x4;
      next_y4 = child_y4;
      next_depth = depth;
    end
  end

  // Counts to add once the CU's entries are read
  always_comb begin
    nom_t chain;
    nom_t beats_cost;
    logic split;
    split = split_try && split_now;
    chain = split ? split_chain : full_chain;
    beats_cost = split ? split_beats : full_beats;
    side_chain = chain;
    add_chain = '0;
    add_beats = '0;
    if (fallback_now) begin
      add_chain = fb_chain;
      add_beats = fb_beats;
    end else if (enter_hyp && !split_alone) begin
      add_chain = enter_side ? '0 : chain;
      add_beats = beats_cost;
    end
  end

  nom_t add_chain_q;
  nom_t add_beats_q;
  nom_t side_chain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      depth <= '0;
      done <= 1'b0;
      eval_pending <= 1'b0;
      fin_next <= 1'b0;
      dl_stale <= '0;
      rec_valid <= 1'b0;
    end else begin
      done <= 1'b0;
      fin_next <= 1'b0;
      if (eval_start) eval_pending <= 1'b0;
      // CUs entered behind a leaf that is not finalized yet, the frames
      // below its parent, stay stale until the leaf's own finalize is done
      if (fin_done) begin
        dl_ptr <= fin_dl_next;
        if (rec_valid && rec_dl_stale) rec_dl_start <= fin_dl_next;
        rec_dl_stale <= 1'b0;
        for (int d = 0; d < NumFrames; d++) begin
          if (!rec_valid || 2'(d) <= rec_parent) begin
            if (dl_stale[d]) frame[d].dl_start <= fin_dl_next;
            dl_stale[d] <= 1'b0;
          end
        end
      end

      // The leaf's result goes to its parent, and its finalize starts once
      // the one before it is done
      if (rec_valid && eval_done) begin
        frame[rec_parent].split_dist <= frame[rec_parent].split_dist + hyp_dist;
        frame[rec_parent].split_rate <= frame[rec_parent].split_rate + hyp_rate
            + (rec_coded ? CostSumW'(split_cost0) : '0);
        rec_decided <= 1'b1;
      end
      if (rec_keep) rec_valid <= 1'b0;
      if (leaf_handover) begin
        rec_valid <= 1'b1;
        rec_decided <= 1'b0;
        rec_parent <= depth - 2'd1;
        rec_coded <= cur.coded;
        rec_pend_count <= cur.pend_count;
        rec_pend_bits <= cur.pend_bits;
        rec_dl_start <= fin_done && dl_stale[depth] && !rec_valid ? fin_dl_next : cur.dl_start;
        rec_dl_stale <= dl_stale[depth] && !(fin_done && !rec_valid);
        pend_count <= '0;
        pend_bits <= '0;
      end
      case (state)
        StIdle: begin
          if (start) begin
            depth <= '0;
            frame[0] <= '0;
            nom <= '0;
            beats <= '0;
            side_open <= 1'b0;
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
            ret_add <= 1'b0;
            state   <= StReturn;
          end else begin
            if (fallback_now) fallback_hit <= 1'b1;
            if (split_try && !fallback_now && !split_now) split_hit <= 1'b1;
            frame[depth].has_2n <= enter_2n && !split_alone;
            frame[depth].has_nxn <= enter_nxn;
            frame[depth].explore <= enter_explore && !fallback_now;
            frame[depth].fallback <= fallback_now;
            frame[depth].tu <= split_try && !fallback_now && split_now;
            frame[depth].beside <= enter_side && !fallback_now && !split_alone;
            frame[depth].rest_chain <= rest_chain;
            frame[depth].rest_beats <= rest_beats;
            frame[depth].rsum_chain <= enter_hyp ? kids_chain : enter_res_chain;
            frame[depth].rsum_beats <= enter_hyp ? kids_beats : enter_res_beats;
            if (depth != 2'd0) begin
              frame[depth-2'd1].remain_chain <= rest_chain;
              frame[depth-2'd1].remain_beats <= rest_beats;
            end
            add_chain_q <= add_chain;
            add_beats_q <= add_beats;
            side_chain_q <= side_chain;
            frame[depth].coded <= enter_inside && depth != 2'd3;
            frame[depth].pend_count <= pend_count;
            frame[depth].pend_bits <= pend_bits;
            frame[depth].dl_start <= dl_now;
            dl_stale[depth] <= fin_open && !fin_done || rec_valid;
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
          nom   <= nom + add_chain_q;
          beats <= beats + add_beats_q;
          if (cur.beside) begin
            side_mark <= nom + side_chain_q;
            side_open <= 1'b1;
          end
          if (cur.explore) begin
            frame[depth].remain_chain <= cur.rest_chain + cur.rsum_chain
                + (hyp_any ? DecisionCost : '0);
            frame[depth].remain_beats <= cur.rest_beats + cur.rsum_beats;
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
          if (rec_valid) begin
            state <= StPost;
          end else if (hyp_any) begin
            nom <= (cur.beside && side_mark > nom ? side_mark : nom) + DecisionCost;
            if (cur.beside) side_open <= 1'b0;
            eval_pending <= 1'b1;
            state <= StEval;
          end else begin
            ret_dist <= cur.split_dist;
            ret_rate <= cur.split_rate + (cur.coded ? CostSumW'(split_cost1) : '0);
            ret_add <= 1'b1;
            state <= StReturn;
          end
        end

        // A leaf below the CTU goes to the record as soon as the evaluation
        // takes it. A leaf CTU is kept here without waiting for J.
        StEval: begin
          if (leaf_handover) begin
            ret_add <= 1'b0;
            state   <= StReturn;
          end else if (judge_start) begin
            if (cur.explore || fin_open) begin
              state <= cur.explore ? StJudge : StDecide;
            end else begin
              ret_dist <= hyp_dist;
              ret_rate <= hyp_rate + (cur.coded ? CostSumW'(split_cost0) : '0);
              ret_add <= 1'b1;
              fin_next <= 1'b1;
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
              ret_add <= 1'b1;
              fin_next <= 1'b1;
              pend_count <= '0;
              pend_bits <= '0;
              state <= StReturn;
            end
          end else begin
            ret_dist <= cur.split_dist;
            ret_rate <= cur.split_rate + CostSumW'(split_cost1);
            ret_add <= 1'b1;
            state <= StReturn;
          end
        end
        StReturn: begin
          if (depth == 2'd0) begin
            if (!fin_open && !rec_valid) begin
              ctu_dist <= ret_dist;
              ctu_rate <= ret_rate;
              dl_count <= dl_now;
              state <= StRelease;
            end
          end else begin
            logic [1:0] parent;
            parent = depth - 2'd1;
            if (ret_add) begin
              frame[parent].split_dist <= frame[parent].split_dist + ret_dist;
              frame[parent].split_rate <= frame[parent].split_rate + ret_rate;
            end
            if (frame[parent].child == 2'd3) begin
              depth <= parent;
              state <= StPost;
            end else begin
              frame[parent].child <= frame[parent].child + 2'd1;
              frame[depth] <= '0;
              frame[depth].x4 <= child_x4;
              frame[depth].y4 <= child_y4;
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
    if (rec_valid) begin
      fin_split_count = rec_pend_count + (rec_coded ? 3'd1 : 3'd0);
      fin_split_bits  = rec_pend_bits;
      fin_dl_addr     = fin_done && rec_dl_stale ? fin_dl_next : rec_dl_start;
    end else begin
      fin_split_count = cur.pend_count + (cur.coded ? 3'd1 : 3'd0);
      fin_split_bits  = cur.pend_bits;
      fin_dl_addr     = cur.dl_start;
    end
  end

  assign eval_x4 = cur.x4;
  assign eval_y4 = cur.y4;
  assign eval_log2 = 3'd6 - {1'b0, depth};
  assign eval_2n = cur.has_2n;
  assign eval_nxn = cur.has_nxn;
  assign eval_tu = cur.tu;
  assign eval_fallback = cur.fallback;
  assign eval_cand = cur.cand;
  assign eval_cand_nxn = nxn_cand;

  // Reported count: the chains, or the beats over two lanes where longer
  nom_t lane_cycles;
  nom_t ctu_count;

  assign lane_cycles = (beats + NomW'(1)) >> 1;
  assign ctu_count = lane_cycles > nom ? lane_cycles : nom;
  assign nominal = ctu_count > NomW'({NominalW{1'b1}}) ? '1 : ctu_count[NominalW-1:0];

endmodule
