// Flat quantizer for one beat of coefficients.
// The 16x15-bit product is taken as two 8x15-bit halves with the offset in the
// low one, and the second stage adds them, shifts by qbits and clips to 16 bits.
module tpz_rdo_quant
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  beat_t                      beat_in,
    input  quant_par_t                 par_in,
    input  coef_t      [BeatElems-1:0] coef_in,
    output beat_t                      beat_out,
    output coef_t      [BeatElems-1:0] level_out
);

  localparam int unsigned MagW = 16;
  localparam int unsigned PartW = 23;
  localparam int unsigned ProdW = 33;

  beat_t beat_q[QuantLatency];
  logic [4:0] qbits_q;
  logic [BeatElems-1:0] sign_q;

  logic [BeatElems-1:0][ProdW-1:0] part_low_q;
  logic [BeatElems-1:0][PartW-1:0] part_high_q;
  coef_t [BeatElems-1:0] level_q;

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < QuantLatency; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < QuantLatency; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // Magnitude and partial products, the offset entering the low product as one
  // more row of its tree
  logic [ProdW-1:0] offset;

  assign offset = ProdW'(171) << (par_in.qbits - 5'd9);

  always_ff @(posedge clk) begin
    qbits_q <= par_in.qbits;
    for (int e = 0; e < BeatElems; e++) begin
      logic [MagW-1:0] magnitude;
      magnitude = coef_in[e][CoefW-1] ? MagW'(-coef_in[e]) : MagW'(coef_in[e]);
      sign_q[e] <= coef_in[e][CoefW-1];
      part_low_q[e] <= ProdW'(magnitude[7:0]) * ProdW'(par_in.scale) + offset;
      part_high_q[e] <= PartW'(magnitude[15:8]) * PartW'(par_in.scale);
    end
  end

  // Sum, shift by qbits, sign and clip
  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      logic [ProdW-1:0] shifted;
      shifted = (part_low_q[e] + (ProdW'(part_high_q[e]) << 8)) >> qbits_q;
      if (sign_q[e]) begin
        level_q[e] <= (shifted > ProdW'(32768)) ? 16'sh8000 : coef_t'(-shifted);
      end else begin
        level_q[e] <= (shifted > ProdW'(32767)) ? 16'sh7fff : coef_t'(shifted);
      end
    end
  end

  assign beat_out  = beat_q[QuantLatency-1];
  assign level_out = level_q;

endmodule
