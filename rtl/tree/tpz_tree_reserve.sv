// Reserve of a CU, registered: what the fallback walk charges for it.
// We count n(e), the CUs of depth e inside the picture part of the CU, and
// every CU of depth min(DEPTH_MIN, 3) or deeper that is inside and not within
// another such CU is coded by its fallback.
module tpz_tree_reserve
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,

    input logic [       3:0] x4,
    input logic [       3:0] y4,
    input logic [       1:0] depth,
    input logic [       5:0] luma_cols4,
    input logic [       5:0] luma_rows4,
    input logic [DepthW-1:0] depth_min,

    output nom_t chain,
    output nom_t beats
);

  logic [1:0] leaf_depth;
  logic nxn_leaf;
  logic [5:0] span;
  logic [5:0] width;
  logic [5:0] height;
  logic [3:0][6:0] fits;
  logic [3:0][6:0] leaves;
  nom_t sum_chain;
  nom_t sum_beats;

  assign leaf_depth = depth_min >= 3'd3 ? 2'd3 : depth_min[1:0];
  assign nxn_leaf   = depth_min == 3'd4;

  // Picture part of the CU in 4x4 units
  always_comb begin
    span   = 6'd16 >> depth;
    width  = luma_cols4 <= {2'b00, x4} ? '0 : luma_cols4 - {2'b00, x4};
    height = luma_rows4 <= {2'b00, y4} ? '0 : luma_rows4 - {2'b00, y4};
    if (width > span) width = span;
    if (height > span) height = span;
    for (int e = 0; e < 4; e++) begin
      fits[e] = 7'(4'(width >> (4 - e))) * 7'(4'(height >> (4 - e)));
    end
  end

  // Fallback costs of the coded CUs
  always_comb begin
    sum_chain = '0;
    sum_beats = '0;
    for (int e = 0; e < 4; e++) begin
      leaves[e] = '0;
      if (2'(e) >= leaf_depth) begin
        leaves[e] = fits[e];
        if (e > 0 && 2'(e - 1) >= leaf_depth) leaves[e] = fits[e] - (fits[e-1] << 2);
      end
      sum_chain = sum_chain + NomW'(leaves[e]) * (e == 3 && nxn_leaf ? NxnFallbackChain
          : FallbackChain[e]);
      sum_beats = sum_beats + NomW'(leaves[e]) * FallbackBeats[e];
    end
  end

  always_ff @(posedge clk) begin
    chain <= sum_chain;
    beats <= sum_beats;
  end

endmodule
