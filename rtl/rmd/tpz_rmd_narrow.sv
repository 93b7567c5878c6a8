// Rough split choice of the CUs of depths 0 to 2
//
// We keep the best rough cost B of every searched PU of depths 0 to 3 as the
// ranker writes it, and fold the NxN sum of each 8x8 CU into its depth-3 entry
// as soon as its fourth 4x4 PU is ranked. Once the CTU is ranked, a short pass
// climbs through the narrowed depths, one CU per cycle through a five-stage
// pipeline, and writes each narrowed CU's tree cost T over its B and its
// choice into the candidate store. A depth waits for the one below it to drain.
module tpz_rmd_narrow
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic [      DepthW-1:0] depth_min,
    input logic [      DepthW-1:0] depth_max,
    input logic [SplitMarginW-1:0] split_margin,

    input logic             cost_wr_en,
    input pu_t              cost_wr_pu,
    input logic [JrmdW-1:0] cost_wr_jrmd,

    input  logic run,
    output logic finished,

    output logic                    choice_wr_en,
    output logic    [NarrowPuW-1:0] choice_wr_pu,
    output narrow_e                 choice_wr_value
);

  // B is doubled at depths 0 and 1, and T never exceeds B within a narrowed
  // CU, so four children fit in two more bits
  localparam int unsigned BestW = JrmdW + 1;
  localparam int unsigned NxnW = JrmdW + 2;
  localparam int unsigned KidsW = BestW + 2;
  localparam int unsigned ScaledW = KidsW + 4;

  typedef logic [BestW-1:0] best_t;

  best_t cost0;
  best_t [3:0] cost1;
  best_t [15:0] cost2;
  best_t [63:0] cost3;
  logic [NarrowPus-1:0] searched;

  // Shared read: a CU and its four children, for the pass and the NxN fold
  logic [1:0] rd_depth;
  logic [3:0] rd_n;
  best_t rd_own;
  best_t [3:0] rd_child;

  always_comb begin
    case (rd_depth)
      2'd2: begin
        rd_own = cost2[rd_n];
        for (int j = 0; j < 4; j++) rd_child[j] = cost3[{rd_n, 2'(j)}];
      end
      2'd1: begin
        rd_own = cost1[rd_n[1:0]];
        for (int j = 0; j < 4; j++) rd_child[j] = cost2[{rd_n[1:0], 2'(j)}];
      end
      default: begin
        rd_own   = cost0;
        rd_child = cost1;
      end
    endcase
  end

  // NxN sums, folded one cycle after the fourth 4x4 PU of an 8x8 CU
  logic [NxnW-1:0] nxn_sum;
  logic fold;
  logic [5:0] fold_cu;
  best_t fold_cost;
  logic fold_lower;

  always_ff @(posedge clk) begin
    if (cost_wr_en && cost_wr_pu.depth == 3'd4) begin
      nxn_sum <= (cost_wr_pu.pu_k[1:0] == 2'd0 ? '0 : nxn_sum) + NxnW'(cost_wr_jrmd);
      fold_cu <= cost_wr_pu.pu_k[7:2];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fold <= 1'b0;
    else fold <= cost_wr_en && cost_wr_pu.depth == 3'd4 && cost_wr_pu.pu_k[1:0] == 2'd3;
  end

  assign fold_cost  = rd_child[fold_cu[1:0]];
  assign fold_lower = NxnW'(fold_cost) > nxn_sum;

  // Pass control
  typedef enum logic [1:0] {
    PassIdle,
    PassIssue,
    PassDrain
  } pass_e;

  pass_e pass;
  logic [1:0] depth;
  logic [3:0] node;
  logic [3:0] last_node;
  logic issue;
  logic has_work;
  logic [1:0] first_depth;
  logic draining;

  assign has_work = depth_min < depth_max && depth_min <= 3'd2;
  assign first_depth = depth_max > 3'd2 ? 2'd2 : 2'(depth_max - 3'd1);
  assign last_node = depth == 2'd2 ? 4'd15 : (depth == 2'd1 ? 4'd3 : 4'd0);
  assign issue = pass == PassIssue;

  assign rd_depth = (pass == PassIdle) ? 2'd2 : depth;
  assign rd_n = (pass == PassIdle) ? fold_cu[5:2] : node;

  // Stage registers
  logic [5:1] valid;
  logic [5:1][1:0] st_depth;
  logic [5:1][3:0] st_node;
  best_t s1_own;
  best_t [3:0] s1_child;
  best_t s2_own;
  logic [1:0][BestW:0] s2_pair;
  best_t s3_own;
  logic [KidsW-1:0] s3_kids;
  best_t s4_low;
  logic [KidsW-1:0] s4_diff;
  logic s4_unsplit;
  best_t s5_low;
  logic [KidsW-1:0] s5_diff;
  logic s5_unsplit;
  logic [1:0][ScaledW-1:0] s5_part;

  // The last stage writes in the cycle the others are empty, so the next
  // depth reads every T it needs
  assign draining = valid[4:1] != '0;

  logic [NarrowPuW-1:0] node_pu;

  assign node_pu = NarrowPuW'(PuBase[depth]) + NarrowPuW'(node);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass <= PassIdle;
      depth <= '0;
      node <= '0;
      finished <= 1'b0;
      valid <= '0;
    end else begin
      finished <= 1'b0;
      valid <= {valid[4:1], issue && searched[node_pu]};
      if (start) begin
        pass  <= PassIdle;
        valid <= '0;
      end else begin
        case (pass)
          PassIdle: begin
            if (run && has_work) begin
              pass  <= PassIssue;
              depth <= first_depth;
              node  <= '0;
            end else if (run) finished <= 1'b1;
          end
          PassIssue: begin
            node <= node + 4'd1;
            if (node == last_node) pass <= PassDrain;
          end
          PassDrain: begin
            if (!draining) begin
              if (3'(depth) == depth_min) begin
                pass <= PassIdle;
                finished <= 1'b1;
              end else begin
                pass  <= PassIssue;
                depth <= depth - 2'd1;
                node  <= '0;
              end
            end
          end
          default: pass <= PassIdle;
        endcase
      end
    end
  end

  // Children summed in two steps
  always_ff @(posedge clk) begin
    st_depth[1] <= depth;
    st_node[1]  <= node;
    s1_own      <= rd_own;
    s1_child    <= rd_child;
    for (int stage = 2; stage <= 5; stage++) begin
      st_depth[stage] <= st_depth[stage-1];
      st_node[stage]  <= st_node[stage-1];
    end

    s2_own <= s1_own;
    s2_pair[0] <= (BestW + 1)'(s1_child[0]) + (BestW + 1)'(s1_child[1]);
    s2_pair[1] <= (BestW + 1)'(s1_child[2]) + (BestW + 1)'(s1_child[3]);

    s3_own <= s2_own;
    s3_kids <= KidsW'(s2_pair[0]) + KidsW'(s2_pair[1]);
  end

  // The costlier side loses when 16 times its excess over the cheaper side
  // beats SPLIT_MARGIN times the cheaper side, which is the rule's
  // 16 * a > (16 + m) * b without a multiply of the larger operand
  always_ff @(posedge clk) begin
    logic [  KidsW:0] own_less_kids;
    logic [KidsW-1:0] kids_less_own;
    own_less_kids = (KidsW + 1)'(s3_own) - (KidsW + 1)'(s3_kids);
    kids_less_own = s3_kids - KidsW'(s3_own);
    s4_unsplit <= own_less_kids[KidsW];
    s4_low <= own_less_kids[KidsW] ? s3_own : best_t'(s3_kids);
    s4_diff <= own_less_kids[KidsW] ? kids_less_own : KidsW'(own_less_kids);

    s5_low <= s4_low;
    s5_diff <= s4_diff;
    s5_unsplit <= s4_unsplit;
    s5_part[0] <= (split_margin[0] ? ScaledW'(s4_low) : '0)
        + (split_margin[1] ? ScaledW'(s4_low) << 1 : '0);
    s5_part[1] <= (split_margin[2] ? ScaledW'(s4_low) << 2 : '0)
        + (split_margin[3] ? ScaledW'(s4_low) << 3 : '0);
  end

  logic loses;

  assign loses = {s5_diff, 4'd0} > s5_part[0] + s5_part[1];

  assign choice_wr_en = valid[5];
  assign choice_wr_pu = NarrowPuW'(PuBase[st_depth[5]]) + NarrowPuW'(st_node[5]);
  assign choice_wr_value = !loses ? NarrowNone : (s5_unsplit ? NarrowUnsplit : NarrowSplit);

  // One write port for the costs, so that each entry only needs an enable.
  // B from the ranker, the NxN fold and T from the pass never meet.
  logic wr_en;
  logic [1:0] wr_depth;
  logic [5:0] wr_index;
  best_t wr_cost;

  always_comb begin
    wr_en = 1'b1;
    if (fold) begin
      wr_en = fold_lower;
      wr_depth = 2'd3;
      wr_index = fold_cu;
      wr_cost = best_t'(nxn_sum);
    end else if (valid[5]) begin
      wr_depth = st_depth[5];
      wr_index = 6'(st_node[5]);
      wr_cost  = s5_low;
    end else begin
      wr_en = cost_wr_en && cost_wr_pu.depth <= 3'd3;
      wr_depth = 2'(cost_wr_pu.depth);
      wr_index = cost_wr_pu.pu_k[5:0];
      wr_cost = cost_wr_pu.depth <= 3'd1 ? {cost_wr_jrmd, 1'b0} : best_t'(cost_wr_jrmd);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      case (wr_depth)
        2'd0: cost0 <= wr_cost;
        2'd1: cost1[wr_index[1:0]] <= wr_cost;
        2'd2: cost2[wr_index[3:0]] <= wr_cost;
        default: cost3[wr_index] <= wr_cost;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) searched <= '0;
    else if (start) searched <= '0;
    else if (cost_wr_en && cost_wr_pu.depth <= 3'd2) begin
      searched[NarrowPuW'(PuBase[cost_wr_pu.depth])+NarrowPuW'(cost_wr_pu.pu_k)] <= 1'b1;
    end
  end

endmodule
