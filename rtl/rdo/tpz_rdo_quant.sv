// Flat quantizer for one beat of coefficients.
// The 16x15-bit product is split into two 8x15-bit halves over two stages, then
// the offset is added, the sum shifted by qbits and the level clipped to 16 bits.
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
  quant_par_t par_q[QuantLatency-2];

  logic [BeatElems-1:0] sign_q[QuantLatency-1];
  logic [BeatElems-1:0][MagW-1:0] mag_q;
  logic [BeatElems-1:0][PartW-1:0] part_low_q;
  logic [BeatElems-1:0][PartW-1:0] part_high_q;
  logic [BeatElems-1:0][ProdW-1:0] sum_q;
  logic [BeatElems-1:0][ProdW-1:0] shifted_q;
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

  always_ff @(posedge clk) begin
    par_q[0]  <= par_in;
    sign_q[0] <= '0;
    for (int e = 0; e < BeatElems; e++) sign_q[0][e] <= coef_in[e][CoefW-1];
    for (int stage = 1; stage < QuantLatency - 2; stage++) par_q[stage] <= par_q[stage-1];
    for (int stage = 1; stage < QuantLatency - 1; stage++) sign_q[stage] <= sign_q[stage-1];
  end

  // Magnitude
  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      mag_q[e] <= coef_in[e][CoefW-1] ? MagW'(-coef_in[e]) : MagW'(coef_in[e]);
    end
  end

  // Partial products
  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      part_low_q[e]  <= PartW'(mag_q[e][7:0]) * PartW'(par_q[0].scale);
      part_high_q[e] <= PartW'(mag_q[e][15:8]) * PartW'(par_q[0].scale);
    end
  end

  // Product plus offset
  logic [ProdW-1:0] offset;

  assign offset = ProdW'(171) << (par_q[1].qbits - 5'd9);

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      sum_q[e] <= ProdW'(part_low_q[e]) + (ProdW'(part_high_q[e]) << 8) + offset;
    end
  end

  // Shift by qbits
  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) shifted_q[e] <= sum_q[e] >> par_q[2].qbits;
  end

  // Sign and clip
  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      if (sign_q[3][e]) begin
        level_q[e] <= (shifted_q[e] > ProdW'(32768)) ? 16'sh8000 : coef_t'(-shifted_q[e]);
      end else begin
        level_q[e] <= (shifted_q[e] > ProdW'(32767)) ? 16'sh7fff : coef_t'(shifted_q[e]);
      end
    end
  end

  assign beat_out  = beat_q[QuantLatency-1];
  assign level_out = level_q;

endmodule
