// Rough split choice of the CUs of depths 0 to 2
//
// We keep the best rough cost B of every searched PU of depths 0 to 3 as the
// ranker writes it. The CUs of the deepest ranked depth finish in z-scan
// order, and each one adds its tree cost T to its parent's sum. The fourth
// child decides the parent in the next cycle, whose T then climbs one depth a
// cycle in the same way, so the last choice is written three cycles after the
// last PU at most, before the CTU is handed over.
module tpz_rmd_narrow
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic [      DepthW-1:0] depth_max,
    input logic                    rough_split,
    input logic [SplitMarginW-1:0] split_margin,

    input logic             cost_wr_en,
    input pu_t              cost_wr_pu,
    input logic [JrmdW-1:0] cost_wr_jrmd,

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

  // B of every searched PU
  best_t cost0;
  best_t [3:0] cost1;
  best_t [15:0] cost2;
  best_t [63:0] cost3;
  logic [NarrowPus-1:0] searched;
  best_t wr_cost;

  assign wr_cost = cost_wr_pu.depth <= 3'd1 ? {cost_wr_jrmd, 1'b0} : best_t'(cost_wr_jrmd);

  always_ff @(posedge clk) begin
    if (cost_wr_en) begin
      case (cost_wr_pu.depth)
        3'd0: cost0 <= wr_cost;
        3'd1: cost1[cost_wr_pu.pu_k[1:0]] <= wr_cost;
        3'd2: cost2[cost_wr_pu.pu_k[3:0]] <= wr_cost;
        3'd3: cost3[cost_wr_pu.pu_k[5:0]] <= wr_cost;
        default: ;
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

  // NxN sum of an 8x8 CU, complete with its fourth 4x4 PU
  logic [NxnW-1:0] nxn_sum;
  logic [NxnW-1:0] nxn_total;
  best_t nxn_own;

  assign nxn_total = (cost_wr_pu.pu_k[1:0] == 2'd0 ? '0 : nxn_sum) + NxnW'(cost_wr_jrmd);
  assign nxn_own   = cost3[cost_wr_pu.pu_k[7:2]];

  always_ff @(posedge clk) begin
    if (cost_wr_en && cost_wr_pu.depth == 3'd4) nxn_sum <= nxn_total;
  end

  // Leaves: the CUs of DEPTH_MAX, an 8x8 CU once its NxN sum is complete.
  // Edge CUs deeper than DEPTH_MAX are ranked after them and play no part.
  logic nxn_last;
  logic leaf_now;
  logic [1:0] leaf_parent;

  assign nxn_last = cost_wr_pu.depth == 3'd4 && cost_wr_pu.pu_k[1:0] == 2'd3;
  assign leaf_now = cost_wr_en && depth_max != 3'd0
      && (depth_max == 3'd4 ? nxn_last : cost_wr_pu.depth == depth_max);
  assign leaf_parent = depth_max == 3'd4 ? 2'd2 : 2'(depth_max - 3'd1);

  logic leaf_valid;
  logic [5:0] leaf_index;
  best_t leaf_cost;

  always_ff @(posedge clk) begin
    if (!rst_n) leaf_valid <= 1'b0;
    else leaf_valid <= leaf_now;
  end

  always_ff @(posedge clk) begin
    if (leaf_now && depth_max == 3'd4) begin
      leaf_index <= cost_wr_pu.pu_k[7:2];
      leaf_cost  <= NxnW'(nxn_own) > nxn_total ? best_t'(nxn_total) : nxn_own;
    end else if (leaf_now) begin
      leaf_index <= cost_wr_pu.pu_k[5:0];
      leaf_cost  <= wr_cost;
    end
  end

  // T of a decided CU, on its way into its parent's sum
  logic up_valid;
  logic [1:0] up_depth;
  logic [3:0] up_index;
  best_t up_cost;
  logic [1:0] up_parent;

  assign up_parent = up_depth - 2'd1;

  // Sums of T over the children seen so far, one per parent depth. A leaf and
  // a climbing T always add into different depths.
  logic [2:0][KidsW-1:0] kids_sum;
  logic [KidsW-1:0] leaf_kids;
  logic [KidsW-1:0] up_kids;

  assign leaf_kids = (leaf_index[1:0] == 2'd0 ? '0 : kids_sum[leaf_parent]) + KidsW'(leaf_cost);
  assign up_kids   = (up_index[1:0] == 2'd0 ? '0 : kids_sum[up_parent]) + KidsW'(up_cost);

  always_ff @(posedge clk) begin
    if (leaf_valid) kids_sum[leaf_parent] <= leaf_kids;
    if (up_valid) kids_sum[up_parent] <= up_kids;
  end

  // Node decided by its fourth child. Fourth leaves come at least four
  // cycles apart, and a T climbs for at most two cycles after its leaf's
  // parent is decided, so a leaf and a climbing T never decide in one cycle.
  logic node_from_leaf;
  logic node_from_up;
  logic node_valid;
  logic [1:0] node_depth;
  logic [3:0] node_index;
  logic [NarrowPuW-1:0] node_pu;
  logic [KidsW-1:0] node_kids;
  best_t node_own;

  assign node_from_leaf = leaf_valid && leaf_index[1:0] == 2'd3;
  assign node_from_up = up_valid && up_index[1:0] == 2'd3;
  assign node_depth = node_from_leaf ? leaf_parent : up_parent;
  assign node_index = node_from_leaf ? leaf_index[5:2] : 4'(up_index[3:2]);
  assign node_kids = node_from_leaf ? leaf_kids : up_kids;
  assign node_pu = NarrowPuW'(PuBase[node_depth]) + NarrowPuW'(node_index);
  assign node_valid = (node_from_leaf || node_from_up) && searched[node_pu];

  always_comb begin
    case (node_depth)
      2'd2: node_own = cost2[node_index];
      2'd1: node_own = cost1[node_index[1:0]];
      default: node_own = cost0;
    endcase
  end

  // The costlier side loses when 16 times its excess over the cheaper side
  // beats SPLIT_MARGIN times the cheaper side, which is the rule's
  // 16 * a > (16 + m) * b without a multiply of the larger operand
  logic [KidsW:0] own_less_kids;
  logic node_unsplit;
  best_t node_low;
  logic [KidsW-1:0] node_diff;
  logic [ScaledW-1:0] node_scaled;
  logic node_loses;

  assign own_less_kids = (KidsW + 1)'(node_own) - (KidsW + 1)'(node_kids);
  assign node_unsplit = own_less_kids[KidsW];
  assign node_low = node_unsplit ? node_own : best_t'(node_kids);
  assign node_diff = node_unsplit ? node_kids - KidsW'(node_own) : KidsW'(own_less_kids);
  assign node_scaled = (split_margin[0] ? ScaledW'(node_low) : '0)
      + (split_margin[1] ? ScaledW'(node_low) << 1 : '0)
      + (split_margin[2] ? ScaledW'(node_low) << 2 : '0)
      + (split_margin[3] ? ScaledW'(node_low) << 3 : '0);
  assign node_loses = {node_diff, 4'd0} > node_scaled;

  // A CU is narrowed only where its parent's PU is searched, except that one
  // decided by leaves, whose CUs explore no split, may also go to its split
  logic [NarrowPuW-1:0] parent_pu;
  logic parent_searched;
  logic split_allowed;

  assign parent_pu = node_depth == 2'd2 ? NarrowPuW'(PuBase[1]) + NarrowPuW'(node_index[3:2])
      : NarrowPuW'(PuBase[0]);
  assign parent_searched = node_depth != 2'd0 && searched[parent_pu];
  assign split_allowed = parent_searched || node_from_leaf;

  assign choice_wr_en = node_valid && rough_split;
  assign choice_wr_pu = node_pu;

  always_comb begin
    choice_wr_value = NarrowNone;
    if (node_loses && node_unsplit && parent_searched) choice_wr_value = NarrowUnsplit;
    else if (node_loses && !node_unsplit && split_allowed) choice_wr_value = NarrowSplit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) up_valid <= 1'b0;
    else up_valid <= node_valid && node_depth != 2'd0;
  end

  always_ff @(posedge clk) begin
    if (node_valid) begin
      up_depth <= node_depth;
      up_index <= node_index;
      up_cost  <= node_low;
    end
  end

endmodule
