// Rate-distortion cost J = D + ((lambda * R) >> 12) in three stages.
// We split the 28x24 product into four 14x12 partial products. Every partial
// product but the lowest is a multiple of 2^12, so the shift can be applied to
// the lowest one alone, and J is the sum of five terms in one carry-save tree.
module tpz_tree_rdcost
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned LambdaW = LambdaRdoW + 4,
    localparam int unsigned LambdaLowW = LambdaW / 2,
    localparam int unsigned RateLowW = CostSumW / 2
) (
    input logic clk,
    input logic rst_n,

    input logic [LambdaW-1:0] lambda,

    input  logic                in_valid,
    input  logic [   DistW-1:0] in_dist,
    input  logic [CostSumW-1:0] in_rate,
    output logic                out_valid,
    output logic [      JW-1:0] out_j
);

  // The shifts below hold for these splits only
  if (LambdaLowW != 14 || RateLowW != 12) begin : g_split_check
    $error("tpz_tree_rdcost expects a 14-bit lambda split and a 12-bit rate split");
  end

  localparam int unsigned LambdaHighW = LambdaW - LambdaLowW;
  localparam int unsigned RateHighW = CostSumW - RateLowW;
  localparam int unsigned PartW = LambdaHighW + RateHighW;

  logic [2:0] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else valid <= {valid[1:0], in_valid};
  end

  assign out_valid = valid[2];

  // Operands
  logic [   DistW-1:0] dist0;
  logic [CostSumW-1:0] rate0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      dist0 <= in_dist;
      rate0 <= in_rate;
    end
  end

  // Partial products
  logic [DistW-1:0] dist1;
  logic [PartW-1:0] low_low;
  logic [PartW-1:0] low_high;
  logic [PartW-1:0] high_low;
  logic [PartW-1:0] high_high;

  always_ff @(posedge clk) begin
    logic [LambdaLowW-1:0] lambda_low;
    logic [LambdaHighW-1:0] lambda_high;
    logic [RateLowW-1:0] rate_low;
    logic [RateHighW-1:0] rate_high;
    lambda_low = lambda[LambdaLowW-1:0];
    lambda_high = lambda[LambdaW-1:LambdaLowW];
    rate_low = rate0[RateLowW-1:0];
    rate_high = rate0[CostSumW-1:RateLowW];
    dist1 <= dist0;
    low_low <= PartW'(lambda_low) * PartW'(rate_low);
    low_high <= PartW'(lambda_low) * PartW'(rate_high);
    high_low <= PartW'(lambda_high) * PartW'(rate_low);
    high_high <= PartW'(lambda_high) * PartW'(rate_high);
  end

  // Sum
  always_ff @(posedge clk) begin
    out_j <= JW'(dist1) + JW'(low_low >> 12) + JW'(low_high) + (JW'(high_low) << 2) +
        (JW'(high_high) << 14);
  end

endmodule
