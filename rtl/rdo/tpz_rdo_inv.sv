// One pass of the inverse DCT on a beat: one 16-point line or two 8-point lines.
// The even and odd halves are sums of constant products, and the output
// butterflies put them back together. Every output is clipped to 16 bits, which
// is the standard's clip after the first pass and exact after the second.
module tpz_rdo_inv
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit ColumnPass = 1'b1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  beat_t                 beat_in,
    input  coef_t [BeatElems-1:0] data_in,
    output beat_t                 beat_out,
    output coef_t [BeatElems-1:0] data_out
);

  localparam int unsigned ProdW = 24;
  localparam int unsigned SumW = 30;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;

  beat_t beat_q[InvLatency];

  coef_t [1:0][7:0] line;
  prod_t [1:0][3:0][3:0] prod_even_q;
  prod_t [1:0][3:0][3:0] prod_odd_q;
  prod_t [7:0][7:0] prod16_q;
  sum_t [1:0][3:0] even_q;
  sum_t [1:0][3:0] odd_q;
  sum_t [7:0][1:0] odd16_part_q;
  sum_t [1:0][7:0] half_q;
  sum_t [7:0] odd16_q;
  coef_t [BeatElems-1:0] out_q;

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < InvLatency; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < InvLatency; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // Even coefficients of a 16-point line feed the 8-point unit
  always_comb begin
    for (int j = 0; j < 8; j++) begin
      line[0][j] = (beat_in.log2_size == 3'd4) ? data_in[2*j] : data_in[j];
      line[1][j] = data_in[8+j];
    end
  end

  // Constant products
  for (genvar half = 0; half < 2; half++) begin : g_prod8
    for (genvar k = 0; k < 4; k++) begin : g_out
      for (genvar j = 0; j < 4; j++) begin : g_term
        localparam int EvenCoef = dct_coef(2, j, k);
        localparam int OddCoef = dct_coef(3, 2 * j + 1, k);
        always_ff @(posedge clk) begin
          prod_even_q[half][k][j] <= prod_t'(line[half][2*j]) * prod_t'(EvenCoef);
          prod_odd_q[half][k][j]  <= prod_t'(line[half][2*j+1]) * prod_t'(OddCoef);
        end
      end
    end
  end

  for (genvar k = 0; k < 8; k++) begin : g_prod16
    for (genvar j = 0; j < 8; j++) begin : g_term
      localparam int OddCoef = dct_coef(4, 2 * j + 1, k);
      always_ff @(posedge clk) begin
        prod16_q[k][j] <= prod_t'(data_in[2*j+1]) * prod_t'(OddCoef);
      end
    end
  end

  // Partial sums
  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 4; k++) begin
        even_q[half][k] <= sum_t'(prod_even_q[half][k][0]) + sum_t'(prod_even_q[half][k][1])
            + sum_t'(prod_even_q[half][k][2]) + sum_t'(prod_even_q[half][k][3]);
        odd_q[half][k] <= sum_t'(prod_odd_q[half][k][0]) + sum_t'(prod_odd_q[half][k][1])
            + sum_t'(prod_odd_q[half][k][2]) + sum_t'(prod_odd_q[half][k][3]);
      end
    end
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        odd16_part_q[k][part] <= sum_t'(prod16_q[k][4*part]) + sum_t'(prod16_q[k][4*part+1])
            + sum_t'(prod16_q[k][4*part+2]) + sum_t'(prod16_q[k][4*part+3]);
      end
    end
  end

  // 8-point butterflies with the rounding offset folded in
  logic [3:0] shift;
  sum_t rounding;

  always_comb begin
    if (ColumnPass) shift = 4'd7;
    else shift = beat_q[1].bit_depth_10 ? 4'd10 : 4'd12;
    rounding = sum_t'(1) <<< (shift - 4'd1);
  end

  logic [3:0] shift_q;

  always_ff @(posedge clk) begin
    shift_q <= shift;
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 4; k++) begin
        half_q[half][k]   <= even_q[half][k] + odd_q[half][k] + rounding;
        half_q[half][7-k] <= even_q[half][k] - odd_q[half][k] + rounding;
      end
    end
    for (int k = 0; k < 8; k++) odd16_q[k] <= odd16_part_q[k][0] + odd16_part_q[k][1];
  end

  // Output butterfly, shift and clip
  function automatic coef_t clip16(input sum_t value);
    if (value > sum_t'(32767)) return 16'sh7fff;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return coef_t'(value);
  endfunction

  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) begin
      if (beat_q[2].log2_size == 3'd4) begin
        out_q[k]    <= clip16((half_q[0][k] + odd16_q[k]) >>> shift_q);
        out_q[15-k] <= clip16((half_q[0][k] - odd16_q[k]) >>> shift_q);
      end else begin
        out_q[k]   <= clip16(half_q[0][k] >>> shift_q);
        out_q[8+k] <= clip16(half_q[1][k] >>> shift_q);
      end
    end
  end

  assign beat_out = beat_q[InvLatency-1];
  assign data_out = out_q;

endmodule
