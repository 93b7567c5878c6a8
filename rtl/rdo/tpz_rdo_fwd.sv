// One pass of the forward DCT on a beat: one 16-point line or two 8-point lines.
// Both butterfly levels are taken first, then every output is a sum of constant
// products, so the 16-point even half reuses the 8-point unit. The rounding shift
// follows the pass and comes from the beat tag.
module tpz_rdo_fwd
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit ColumnPass = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  beat_t                 beat_in,
    input  coef_t [BeatElems-1:0] data_in,
    output beat_t                 beat_out,
    output coef_t [BeatElems-1:0] data_out
);

  localparam int unsigned StageW = 18;
  localparam int unsigned ProdW = 26;
  localparam int unsigned SumW = 30;

  typedef logic signed [StageW-1:0] stage_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;

  beat_t beat_q[FwdLatency];

  stage_t [BeatElems-1:0] level1_q;
  stage_t [BeatElems-1:0] level2_q;
  prod_t [1:0][7:0][3:0] prod8_q;
  prod_t [7:0][7:0] prod16_q;
  sum_t [1:0][7:0] sum8_q;
  sum_t [7:0][1:0] sum16_q;
  coef_t [BeatElems-1:0] out_q;

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FwdLatency; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < FwdLatency; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // First butterfly, 16-point lines only
  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) begin
      if (beat_in.log2_size == 3'd4) begin
        level1_q[k]   <= stage_t'(data_in[k]) + stage_t'(data_in[15-k]);
        level1_q[8+k] <= stage_t'(data_in[k]) - stage_t'(data_in[15-k]);
      end else begin
        level1_q[k]   <= stage_t'(data_in[k]);
        level1_q[8+k] <= stage_t'(data_in[8+k]);
      end
    end
  end

  // Second butterfly on each 8-point half; the 16-point odd half passes
  always_ff @(posedge clk) begin
    for (int k = 0; k < 4; k++) begin
      level2_q[k]   <= level1_q[k] + level1_q[7-k];
      level2_q[4+k] <= level1_q[k] - level1_q[7-k];
      if (beat_q[0].log2_size == 3'd4) begin
        level2_q[8+k]  <= level1_q[8+k];
        level2_q[12+k] <= level1_q[12+k];
      end else begin
        level2_q[8+k]  <= level1_q[8+k] + level1_q[15-k];
        level2_q[12+k] <= level1_q[8+k] - level1_q[15-k];
      end
    end
  end

  // Constant products
  for (genvar half = 0; half < 2; half++) begin : g_prod8
    for (genvar k = 0; k < 4; k++) begin : g_out
      for (genvar j = 0; j < 4; j++) begin : g_term
        localparam int EvenCoef = dct_coef(2, k, j);
        localparam int OddCoef = dct_coef(3, 2 * k + 1, j);
        always_ff @(posedge clk) begin
          prod8_q[half][2*k][j]   <= prod_t'(level2_q[8*half+j]) * prod_t'(EvenCoef);
          prod8_q[half][2*k+1][j] <= prod_t'(level2_q[8*half+4+j]) * prod_t'(OddCoef);
        end
      end
    end
  end

  for (genvar k = 0; k < 8; k++) begin : g_prod16
    for (genvar j = 0; j < 8; j++) begin : g_term
      localparam int OddCoef = dct_coef(4, 2 * k + 1, j);
      always_ff @(posedge clk) begin
        prod16_q[k][j] <= prod_t'(level2_q[8+j]) * prod_t'(OddCoef);
      end
    end
  end

  // Partial sums
  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int m = 0; m < 8; m++) begin
        sum8_q[half][m] <= sum_t'(prod8_q[half][m][0]) + sum_t'(prod8_q[half][m][1])
            + sum_t'(prod8_q[half][m][2]) + sum_t'(prod8_q[half][m][3]);
      end
    end
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        sum16_q[k][part] <= sum_t'(prod16_q[k][4*part]) + sum_t'(prod16_q[k][4*part+1])
            + sum_t'(prod16_q[k][4*part+2]) + sum_t'(prod16_q[k][4*part+3]);
      end
    end
  end

  // Rounding shift and output order, the shift taken from the tag a stage early
  logic [3:0] shift;
  logic [3:0] shift_q;
  sum_t rounding_q;

  always_comb begin
    if (ColumnPass) shift = 4'(beat_q[2].log2_size) + 4'd6;
    else shift = 4'(beat_q[2].log2_size) - 4'd1 + (beat_q[2].bit_depth_10 ? 4'd2 : 4'd0);
  end

  always_ff @(posedge clk) begin
    shift_q <= shift;
    rounding_q <= sum_t'(1) <<< (shift - 4'd1);
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < 8; m++) begin
      if (beat_q[3].log2_size == 3'd4) begin
        out_q[2*m]   <= coef_t'((sum8_q[0][m] + rounding_q) >>> shift_q);
        out_q[2*m+1] <= coef_t'((sum16_q[m][0] + sum16_q[m][1] + rounding_q) >>> shift_q);
      end else begin
        out_q[m]   <= coef_t'((sum8_q[0][m] + rounding_q) >>> shift_q);
        out_q[8+m] <= coef_t'((sum8_q[1][m] + rounding_q) >>> shift_q);
      end
    end
  end

  assign beat_out = beat_q[FwdLatency-1];
  assign data_out = out_q;

endmodule
