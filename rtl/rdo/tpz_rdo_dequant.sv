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

  // Rounding offset for a net right shift
  wide_t rounding;
  wide_t [BeatElems-1:0] rounded_q;
  logic left_d_q;
  logic [3:0] amount_d_q;

  assign rounding = left_q ? '0 : wide_t'(1) <<< (amount_q - 4'd1);

  always_ff @(posedge clk) begin
    left_d_q   <= left_q;
    amount_d_q <= amount_q;
    for (int e = 0; e < BeatElems; e++) rounded_q[e] <= wide_t'(prod_q[e]) + rounding;
  end

  // Shift and clip
  wide_t [BeatElems-1:0] scaled;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      scaled[e] = left_d_q ? rounded_q[e] <<< amount_d_q : rounded_q[e] >>> amount_d_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      if (scaled[e] > wide_t'(32767)) coef_q[e] <= 16'sh7fff;
      else if (scaled[e] < -wide_t'(32768)) coef_q[e] <= 16'sh8000;
      else coef_q[e] <= coef_t'(scaled[e]);
    end
  end

  assign beat_out = beat_q[DequantLatency-1];
  assign coef_out = coef_q;

endmodule
