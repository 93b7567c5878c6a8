// One pass of the forward transform on a beat of two 8-point lines, one 16-point
// line or half of a 32-point line. The 8- and 16-point lines use butterflies down
// to the 4-point core and shared shift-and-add products. For a 32-point line we
// hold the first beat, fold the pair into even and odd halves and hand out the
// even coefficients first. The odd products then take two cycles over one set
// of eight output sums, first coefficients 1 to 15 and then 17 to 31.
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
  localparam int unsigned CoreW = StageW + 1;
  localparam int unsigned SumW = 28;
  localparam int unsigned OddSlots = 8;

  typedef logic signed [LineW-1:0] line_t;
  typedef logic signed [StageW-1:0] stage_t;
  typedef logic signed [CoreW-1:0] core_t;
  typedef logic signed [SumW-1:0] sum_t;

  // Negative entries of odd row u, each taken as an inverted product plus one
  function automatic int row_negatives(input int size_log2, input int u);
    int count;
    count = 0;
    for (int k = 0; k < (1 << size_log2) / 2; k++) count += int'(dct_negative(size_log2, u, k));
    return count;
  endfunction

  function automatic sum_t signed_term(input sum_t product, input bit negative);
    return negative ? ~product : product;
  endfunction

  function automatic int unit8_negatives(input int m);
    return m % 2 == 1 ? row_negatives(3, m) : 0;
  endfunction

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
      odd_folded[k] = line_t'(held_q[k]) - line_t'(data_in[15-k]);
      if (wide) folded[k] = line_t'(held_q[k]) + line_t'(data_in[15-k]);
      else folded[k] = line_t'(data_in[k]);
    end
  end

  // Both butterflies in the input cycle, so that the products and their sums
  // have the next cycle to themselves. A 16-point line takes the first level on
  // the whole line and the second on its even half, and an 8x8 beat takes one
  // level on each of its two lines. The 16-point odd half passes to the products.
  stage_t [7:0] level1;
  stage_t [BeatElems-1:0] level2_q;
  line_t [BeatElems-1:0] odd_line_q;

  always_comb begin
    for (int k = 0; k < 8; k++) level1[k] = stage_t'(folded[k]) + stage_t'(folded[15-k]);
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 4; k++) begin
      if (beat_in.log2_size >= 3'd4) begin
        level2_q[k]   <= stage_t'(level1[k]) + stage_t'(level1[7-k]);
        level2_q[4+k] <= stage_t'(level1[k]) - stage_t'(level1[7-k]);
      end else begin
        level2_q[k]   <= stage_t'(folded[k]) + stage_t'(folded[7-k]);
        level2_q[4+k] <= stage_t'(folded[k]) - stage_t'(folded[7-k]);
      end
    end
    for (int k = 0; k < 8; k++) begin
      if (beat_in.log2_size >= 3'd4) level2_q[8+k] <= stage_t'(folded[k]) - stage_t'(folded[15-k]);
      else if (k < 4) level2_q[8+k] <= stage_t'(folded[8+k]) + stage_t'(folded[15-k]);
      else level2_q[8+k] <= stage_t'(folded[4+k]) - stage_t'(folded[19-k]);
    end
    if (beat_in.valid && wide && beat_in.index[0]) odd_line_q <= odd_folded;
  end

  // 8-point units: the 4-point core by butterflies, the odd half by products
  core_t [1:0][1:0] core_sum;
  core_t [1:0][1:0] core_diff;
  logic [1:0][1:0][1:0][CoreW+6:0] core_product;
  logic [1:0][3:0][3:0][StageW+6:0] product8;
  sum_t [1:0][3:0][3:0] term8;
  sum_t [1:0][7:0] sum8_q;

  for (genvar half = 0; half < 2; half++) begin : g_unit8
    for (genvar j = 0; j < 2; j++) begin : g_core
      assign core_sum[half][j]  = core_t'(level2_q[8*half+j]) + core_t'(level2_q[8*half+3-j]);
      assign core_diff[half][j] = core_t'(level2_q[8*half+j]) - core_t'(level2_q[8*half+3-j]);
      tpz_rdo_odd_products #(
          .Points(4),
          .InW   (CoreW)
      ) u_core (
          .value  (core_diff[half][j]),
          .product(core_product[half][j])
      );
    end
    for (genvar j = 0; j < 4; j++) begin : g_odd
      tpz_rdo_odd_products #(
          .Points(8),
          .InW   (StageW)
      ) u_odd (
          .value  (level2_q[8*half+4+j]),
          .product(product8[half][j])
      );
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 4; k++) begin
        for (int j = 0; j < 4; j++) begin
          term8[half][k][j] = signed_term(
            sum_t'(signed'(product8[half][j][dct_odd_index(
              3, 2*k+1, j
            )])),
            dct_negative(
              3, 2 * k + 1, j)
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      sum8_q[half][0] <= (sum_t'(core_sum[half][0]) + sum_t'(core_sum[half][1])) <<< 6;
      sum8_q[half][4] <= (sum_t'(core_sum[half][0]) - sum_t'(core_sum[half][1])) <<< 6;
      sum8_q[half][2] <= sum_t'(signed'(core_product[half][0][0]))
          + sum_t'(signed'(core_product[half][1][1]));
      sum8_q[half][6] <= sum_t'(signed'(core_product[half][0][1]))
          - sum_t'(signed'(core_product[half][1][0]));
      for (int k = 0; k < 4; k++) begin
        sum8_q[half][2*k+1] <= (term8[half][k][0] + term8[half][k][1])
            + (term8[half][k][2] + term8[half][k][3]);
      end
    end
  end

  // 16-point odd half, in two partial sums of four
  logic [7:0][7:0][StageW+6:0] product16;
  sum_t [7:0][7:0] term16;
  sum_t [7:0][1:0] sum16_q;

  for (genvar j = 0; j < 8; j++) begin : g_odd16
    tpz_rdo_odd_products #(
        .Points(16),
        .InW   (StageW)
    ) u_odd (
        .value  (level2_q[8+j]),
        .product(product16[j])
    );
  end

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 8; j++) begin
        term16[k][j] = signed_term(sum_t'(signed'(product16[j][dct_odd_index(4, 2*k+1, j)])),
                                   dct_negative(4, 2 * k + 1, j));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        sum16_q[k][part] <= (term16[k][4*part] + term16[k][4*part+1])
            + (term16[k][4*part+2] + term16[k][4*part+3]);
      end
    end
  end

  // 32-point odd half: slot s gives coefficient 2s + 1 in the cycle after the
  // line is folded and coefficient 2s + 17 in the cycle after that
  logic [BeatElems-1:0][BeatElems-1:0][LineW+6:0] product32;
  logic upper_group;
  logic upper_group_q;
  sum_t [OddSlots-1:0][BeatElems-1:0] term32;
  sum_t [OddSlots-1:0][3:0] sum32_q;

  for (genvar k = 0; k < BeatElems; k++) begin : g_odd32
    tpz_rdo_odd_products #(
        .Points(32),
        .InW   (LineW)
    ) u_odd (
        .value  (odd_line_q[k]),
        .product(product32[k])
    );
  end

  assign upper_group = !(tag_q[0].valid && tag_q[0].log2_size == 3'd5 && tag_q[0].index[0]);

  always_comb begin
    for (int slot = 0; slot < OddSlots; slot++) begin
      for (int k = 0; k < BeatElems; k++) begin
        if (upper_group) begin
          term32[slot][k] = signed_term(
            sum_t'(signed'(product32[k][dct_odd_index(
              5, 2*slot+17, k
            )])),
            dct_negative(
              5, 2 * slot + 17, k)
          );
        end else begin
          term32[slot][k] = signed_term(
            sum_t'(signed'(product32[k][dct_odd_index(
              5, 2*slot+1, k
            )])),
            dct_negative(
              5, 2 * slot + 1, k)
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < OddSlots; slot++) begin
      for (int part = 0; part < 4; part++) begin
        sum32_q[slot][part] <= (term32[slot][4*part] + term32[slot][4*part+1])
            + (term32[slot][4*part+2] + term32[slot][4*part+3]);
      end
    end
    upper_group_q <= upper_group;
  end

  // Totals, rounding and shift. The ones owed for inverted products join the
  // rounding offset.
  logic [3:0] shift;
  sum_t rounding;
  logic [3:0] odd_shift;
  sum_t odd_rounding;
  logic odd_bit_depth_10;

  always_comb begin
    if (ColumnPass) shift = 4'(tag_q[1].log2_size) + 4'd6;
    else shift = 4'(tag_q[1].log2_size) - 4'd1 + (tag_q[1].bit_depth_10 ? 4'd2 : 4'd0);
    rounding = sum_t'(1) <<< (shift - 4'd1);
    odd_bit_depth_10 = upper_group_q ? tag_q[2].bit_depth_10 : tag_q[1].bit_depth_10;
    if (ColumnPass) odd_shift = 4'd11;
    else odd_shift = odd_bit_depth_10 ? 4'd6 : 4'd4;
    odd_rounding = sum_t'(1) <<< (odd_shift - 4'd1);
  end

  coef_t [BeatElems-1:0] out_q;
  coef_t [ OddSlots-1:0] odd_out_q;
  coef_t [ OddSlots-1:0] odd_lower_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < 8; m++) begin
      case (tag_q[1].log2_size)
        3'd3: begin
          out_q[m]   <= coef_t'((sum8_q[0][m] + rounding + sum_t'(unit8_negatives(m))) >>> shift);
          out_q[8+m] <= coef_t'((sum8_q[1][m] + rounding + sum_t'(unit8_negatives(m))) >>> shift);
        end
        default: begin
          out_q[2*m] <= coef_t'((sum8_q[0][m] + rounding + sum_t'(unit8_negatives(m))) >>> shift);
          out_q[2*m+1] <= coef_t'((sum16_q[m][0] + sum16_q[m][1] + rounding + sum_t'(row_negatives(
              4, 2 * m + 1
          ))) >>> shift);
        end
      endcase
    end
    for (int slot = 0; slot < OddSlots; slot++) begin
      odd_out_q[slot] <= coef_t'(((sum32_q[slot][0] + sum32_q[slot][1])
                                  + (sum32_q[slot][2] + sum32_q[slot][3])
                                  + odd_rounding + sum_t'(upper_group_q
                                      ? row_negatives(5, 2 * slot + 17) :
          row_negatives(5, 2 * slot + 1))) >>> odd_shift);
    end
    odd_lower_q <= odd_out_q;
  end

  // A 32-point line leaves one cycle later than the others, odd half second
  logic late;

  assign late = tag_q[TagStages-1].valid && tag_q[TagStages-1].log2_size == 3'd5;
  always_comb begin
    beat_out = late ? tag_q[TagStages-1] : tag_q[FwdLatency-1];
    if (!late && tag_q[FwdLatency-1].log2_size == 3'd5) beat_out.valid = 1'b0;
  end
  assign data_out = (late && tag_q[TagStages-1].index[0]) ? {odd_out_q, odd_lower_q} : out_q;

endmodule
