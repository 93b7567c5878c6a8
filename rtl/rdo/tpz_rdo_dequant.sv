// Flat dequantizer for one beat of levels
module tpz_rdo_dequant
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  beat_t                        beat_in,
    input  dequant_par_t                 par_in,
    input  coef_t        [BeatElems-1:0] level_in,
    output beat_t                        beat_out,
    output coef_t        [BeatElems-1:0] coef_out
);

  localparam int unsigned ProdW = 28;
  localparam int unsigned WideW = 40;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [WideW-1:0] wide_t;

  beat_t beat_q;
  coef_t [BeatElems-1:0] coef_q;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= '0;
    else beat_q <= beat_in;
  end

  // Level times 16 * S with the rounding offset of a net right shift as one more
  // row of the product, then shift and clip in the same cycle
  wide_t rounding;

  assign rounding = par_in.left ? '0 : wide_t'(1) <<< (par_in.amount - 4'd1);

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      wide_t rounded;
      wide_t scaled;
      rounded = wide_t'(prod_t'(level_in[e]) * prod_t'({1'b0, par_in.scale})) + rounding;
      scaled  = par_in.left ? rounded <<< par_in.amount : rounded >>> par_in.amount;
      if (scaled > wide_t'(32767)) coef_q[e] <= 16'sh7fff;
      else if (scaled < -wide_t'(32768)) coef_q[e] <= 16'sh8000;
      else coef_q[e] <= coef_t'(scaled);
    end
  end

  assign beat_out = beat_q;
  assign coef_out = coef_q;

endmodule
