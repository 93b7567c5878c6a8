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

  beat_t beat_q[DequantLatency];
  prod_t [BeatElems-1:0] prod_q;
  coef_t [BeatElems-1:0] coef_q;
  logic left_q;
  logic [3:0] amount_q;

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DequantLatency; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < DequantLatency; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // Level times 16 * S; the shift by Qp'/6 and by bdShift are merged into one
  always_ff @(posedge clk) begin
    left_q <= par_in.per >= par_in.bdshift;
    amount_q <= (par_in.per >= par_in.bdshift) ? par_in.per - par_in.bdshift
                                                : par_in.bdshift - par_in.per;
    for (int e = 0; e < BeatElems; e++) begin
      prod_q[e] <= prod_t'(level_in[e]) * prod_t'({1'b0, par_in.scale});
    end
  end

  // Rounding offset for a net right shift, then shift and clip
  wide_t rounding;

  assign rounding = left_q ? '0 : wide_t'(1) <<< (amount_q - 4'd1);

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      wide_t rounded;
      wide_t scaled;
      rounded = wide_t'(prod_q[e]) + rounding;
      scaled  = left_q ? rounded <<< amount_q : rounded >>> amount_q;
      if (scaled > wide_t'(32767)) coef_q[e] <= 16'sh7fff;
      else if (scaled < -wide_t'(32768)) coef_q[e] <= 16'sh8000;
      else coef_q[e] <= coef_t'(scaled);
    end
  end

  assign beat_out = beat_q[DequantLatency-1];
  assign coef_out = coef_q;

endmodule
