// One pass of the forward transform on a beat of two 8-point lines, one 16-point
// line or half of a 32-point line. The 8- and 16-point lines use two butterfly
// levels and constant products. For a 32-point line we hold the first beat, fold
// the pair into even and odd halves for the 16-point unit and the odd products,
// and hand out the even coefficients first.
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

  localparam int unsigned TagStages = FwdLatency + WidePassExtra;
  localparam int unsigned LineW = 17;
  localparam int unsigned StageW = 20;
  localparam int unsigned ProdW = 28;
  localparam int unsigned SumW = 32;

  typedef logic signed [LineW-1:0] line_t;
  typedef logic signed [StageW-1:0] stage_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;

  beat_t tag_q[TagStages];

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < TagStages; stage++) tag_q[stage] <= '0;
    end else begin
      tag_q[0] <= beat_in;
      for (int stage = 1; stage < TagStages; stage++) tag_q[stage] <= tag_q[stage-1];
    end
  end

  // Input: 32-point pairs folded into even and odd halves
  coef_t [BeatElems-1:0] held_q;
  line_t [BeatElems-1:0] folded;
  line_t [BeatElems-1:0] odd_folded;
  logic wide;

  assign wide = beat_in.log2_size == 3'd5;

  always_ff @(posedge clk) begin
    if (wide && !beat_in.index[0]) held_q <= data_in;
  end

  always_comb begin
    for (int k = 0; k < BeatElems; k++) begin
      if (wide) begin
        folded[k] = line_t'(held_q[k]) + line_t'(data_in[15-k]);
        odd_folded[k] = line_t'(held_q[k]) - line_t'(data_in[15-k]);
      end else begin
        folded[k] = line_t'(data_in[k]);
        odd_folded[k] = '0;
      end
    end
  end

  // First butterfly, 16-point lines only
  stage_t [BeatElems-1:0] level1_q;
  line_t  [BeatElems-1:0] odd_line_d_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) begin
      if (beat_in.log2_size >= 3'd4) begin
        level1_q[k]   <= stage_t'(folded[k]) + stage_t'(folded[15-k]);
        level1_q[8+k] <= stage_t'(folded[k]) - stage_t'(folded[15-k]);
      end else begin
        level1_q[k]   <= stage_t'(folded[k]);
        level1_q[8+k] <= stage_t'(folded[8+k]);
      end
    end
    odd_line_d_q <= odd_folded;
  end

  // Second butterfly on each 8-point half; the 16-point odd half passes
  stage_t [BeatElems-1:0] level2;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      level2[k]   = level1_q[k] + level1_q[7-k];
      level2[4+k] = level1_q[k] - level1_q[7-k];
      if (tag_q[0].log2_size >= 3'd4) begin
        level2[8+k]  = level1_q[8+k];
        level2[12+k] = level1_q[12+k];
      end else begin
        level2[8+k]  = level1_q[8+k] + level1_q[15-k];
        level2[12+k] = level1_q[8+k] - level1_q[15-k];
      end
    end
  end

  // Constant products in the same cycle
  prod_t [1:0][7:0][3:0] prod8;
  prod_t [7:0][7:0] prod16;
  prod_t [15:0][15:0] prod32;
  for (genvar half = 0; half < 2; half++) begin : g_prod8
    for (genvar k = 0; k < 4; k++) begin : g_out
      for (genvar j = 0; j < 4; j++) begin : g_term
        localparam int EvenCoef = dct_coef(2, k, j);
        localparam int OddCoef = dct_coef(3, 2 * k + 1, j);
        always_comb begin
          prod8[half][2*k][j]   = prod_t'(level2[8*half+j]) * prod_t'(EvenCoef);
          prod8[half][2*k+1][j] = prod_t'(level2[8*half+4+j]) * prod_t'(OddCoef);
        end
      end
    end
  end

  for (genvar k = 0; k < 8; k++) begin : g_prod16
    for (genvar j = 0; j < 8; j++) begin : g_term
      localparam int OddCoef = dct_coef(4, 2 * k + 1, j);
      always_comb begin
        prod16[k][j] = prod_t'(level2[8+j]) * prod_t'(OddCoef);
      end
    end
  end

  for (genvar m = 0; m < 16; m++) begin : g_prod32
    for (genvar k = 0; k < 16; k++) begin : g_term
      localparam int OddCoef = dct_coef(5, 2 * m + 1, k);
      always_comb begin
        prod32[m][k] = prod_t'(odd_line_d_q[k]) * prod_t'(OddCoef);
      end
    end
  end

  // Partial sums of four products
  sum_t [ 1:0][7:0] sum8_q;
  sum_t [ 7:0][1:0] sum16_q;
  sum_t [15:0][3:0] sum32_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int m = 0; m < 8; m++) begin
        sum8_q[half][m] <= sum_t'(prod8[half][m][0]) + sum_t'(prod8[half][m][1])
            + sum_t'(prod8[half][m][2]) + sum_t'(prod8[half][m][3]);
      end
    end
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        sum16_q[k][part] <= sum_t'(prod16[k][4*part]) + sum_t'(prod16[k][4*part+1])
            + sum_t'(prod16[k][4*part+2]) + sum_t'(prod16[k][4*part+3]);
      end
    end
    for (int m = 0; m < 16; m++) begin
      for (int part = 0; part < 4; part++) begin
        sum32_q[m][part] <= sum_t'(prod32[m][4*part]) + sum_t'(prod32[m][4*part+1])
            + sum_t'(prod32[m][4*part+2]) + sum_t'(prod32[m][4*part+3]);
      end
    end
  end

  // Totals, rounding and shift
  logic [3:0] shift;
  sum_t rounding;

  always_comb begin
    if (ColumnPass) shift = 4'(tag_q[1].log2_size) + 4'd6;
    else shift = 4'(tag_q[1].log2_size) - 4'd1 + (tag_q[1].bit_depth_10 ? 4'd2 : 4'd0);
    rounding = sum_t'(1) <<< (shift - 4'd1);
  end

  coef_t [BeatElems-1:0] out_q;
  coef_t [BeatElems-1:0] odd_out_q;
  coef_t [BeatElems-1:0] odd_hold_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < 8; m++) begin
      case (tag_q[1].log2_size)
        3'd3: begin
          out_q[m]   <= coef_t'((sum8_q[0][m] + rounding) >>> shift);
          out_q[8+m] <= coef_t'((sum8_q[1][m] + rounding) >>> shift);
        end
        default: begin
          out_q[2*m]   <= coef_t'((sum8_q[0][m] + rounding) >>> shift);
          out_q[2*m+1] <= coef_t'((sum16_q[m][0] + sum16_q[m][1] + rounding) >>> shift);
        end
      endcase
    end
    for (int m = 0; m < 16; m++) begin
      odd_out_q[m] <= coef_t'((sum32_q[m][0] + sum32_q[m][1] + sum32_q[m][2] + sum32_q[m][3]
                               + rounding) >>> shift);
    end
    odd_hold_q <= odd_out_q;
  end

  // A 32-point line leaves one cycle later than the others, odd half second
  logic late;

  assign late = tag_q[TagStages-1].valid && tag_q[TagStages-1].log2_size == 3'd5;
  always_comb begin
    beat_out = late ? tag_q[TagStages-1] : tag_q[FwdLatency-1];
    if (!late && tag_q[FwdLatency-1].log2_size == 3'd5) beat_out.valid = 1'b0;
  end
  assign data_out = (late && tag_q[TagStages-1].index[0]) ? odd_hold_q : out_q;

endmodule
