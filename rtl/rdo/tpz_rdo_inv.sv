// One pass of the inverse transform on a beat of two 8-point lines, one 16-point
// line or half of a 32-point line. Sums stay at full precision until the last
// stage shifts and clips them to 16 bits.
// A 32-point line comes as its even coefficients and then its odd ones. We run
// the even beat through the 16-point unit and hold the result until the odd
// sums are in, then hand out the two halves of the line. The odd sums take two
// cycles over one set of products, coefficients 1 to 15 of the odd beat first
// and 17 to 31 in the next cycle.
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
    output beat_t                 next_beat,
    output coef_t [BeatElems-1:0] data_out
);

  localparam int unsigned TagStages = InvLatency + WidePassExtra;
  localparam int unsigned ProdW = CoefW + 7;
  localparam int unsigned SumW = 28;
  localparam int unsigned OddSlots = 8;

  typedef logic signed [SumW-1:0] sum_t;

  // Negative entries of column k over the odd rows, each taken as an inverted
  // product plus one
  function automatic int column_negatives(input int size_log2, input int k);
    int count;
    count = 0;
    for (int j = 0; j < (1 << size_log2) / 2; j++) begin
      count += int'(dct_negative(size_log2, 2 * j + 1, k));
    end
    return count;
  endfunction

  function automatic sum_t signed_term(input sum_t product, input bit negative);
    return negative ? ~product : product;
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

  // Even coefficients of a 16-point line feed the 8-point unit
  coef_t [1:0][7:0] line;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      line[0][j] = (beat_in.log2_size >= 3'd4) ? data_in[2*j] : data_in[j];
      line[1][j] = data_in[8+j];
    end
  end

  // 8-point units: the 4-point core by butterflies, the odd half by products
  logic [1:0][1:0][1:0][ProdW-1:0] core_product;
  logic [1:0][3:0][3:0][ProdW-1:0] product8;
  sum_t [1:0][1:0] core_even;
  sum_t [1:0][1:0] core_odd;
  sum_t [1:0][3:0][3:0] term8;
  sum_t [1:0][3:0] even_q;
  sum_t [1:0][3:0] odd_q;

  for (genvar half = 0; half < 2; half++) begin : g_unit8
    for (genvar j = 0; j < 2; j++) begin : g_core
      tpz_rdo_odd_products #(
          .Points(4),
          .InW   (CoefW)
      ) u_core (
          .value  (line[half][4*j+2]),
          .product(core_product[half][j])
      );
    end
    for (genvar j = 0; j < 4; j++) begin : g_odd
      tpz_rdo_odd_products #(
          .Points(8),
          .InW   (CoefW)
      ) u_odd (
          .value  (line[half][2*j+1]),
          .product(product8[half][j])
      );
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      core_even[half][0] = (sum_t'(line[half][0]) + sum_t'(line[half][4])) <<< 6;
      core_even[half][1] = (sum_t'(line[half][0]) - sum_t'(line[half][4])) <<< 6;
      core_odd[half][0] = sum_t'(signed'(core_product[half][0][0]))
          + sum_t'(signed'(core_product[half][1][1]));
      core_odd[half][1] = sum_t'(signed'(core_product[half][0][1]))
          - sum_t'(signed'(core_product[half][1][0]));
      for (int k = 0; k < 4; k++) begin
        for (int j = 0; j < 4; j++) begin
          term8[half][k][j] = signed_term(
            sum_t'(signed'(product8[half][j][dct_odd_index(
              3, 2*j+1, k
            )])),
            dct_negative(
              3, 2 * j + 1, k)
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      even_q[half][0] <= core_even[half][0] + core_odd[half][0];
      even_q[half][1] <= core_even[half][1] + core_odd[half][1];
      even_q[half][2] <= core_even[half][1] - core_odd[half][1];
      even_q[half][3] <= core_even[half][0] - core_odd[half][0];
      for (int k = 0; k < 4; k++) begin
        odd_q[half][k] <= (term8[half][k][0] + term8[half][k][1])
            + (term8[half][k][2] + term8[half][k][3]);
      end
    end
  end

  // 16-point odd half, in two partial sums of four
  logic [7:0][7:0][ProdW-1:0] product16;
  sum_t [7:0][7:0] term16;
  sum_t [7:0][1:0] odd16_part_q;

  for (genvar j = 0; j < 8; j++) begin : g_odd16
    tpz_rdo_odd_products #(
        .Points(16),
        .InW   (CoefW)
    ) u_odd (
        .value  (data_in[2*j+1]),
        .product(product16[j])
    );
  end

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 8; j++) begin
        term16[k][j] = signed_term(sum_t'(signed'(product16[j][dct_odd_index(4, 2*j+1, k)])),
                                   dct_negative(4, 2 * j + 1, k));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        odd16_part_q[k][part] <= (term16[k][4*part] + term16[k][4*part+1])
            + (term16[k][4*part+2] + term16[k][4*part+3]);
      end
    end
  end

  // 32-point odd half: slot s takes coefficient 2s + 1 from the odd beat, and
  // coefficient 2s + 17 held from it in the next cycle
  coef_t [OddSlots-1:0] odd_upper_q;
  logic upper_group;
  coef_t [OddSlots-1:0] odd_input;
  logic [OddSlots-1:0][BeatElems-1:0][ProdW-1:0] product32;
  sum_t [BeatElems-1:0][OddSlots-1:0] term32;
  sum_t [BeatElems-1:0][1:0] odd32_part_q;

  assign upper_group = tag_q[0].valid && tag_q[0].log2_size == 3'd5 && tag_q[0].index[0];

  always_ff @(posedge clk) begin
    if (beat_in.valid && beat_in.log2_size == 3'd5 && beat_in.index[0]) begin
      for (int slot = 0; slot < OddSlots; slot++) odd_upper_q[slot] <= data_in[OddSlots+slot];
    end
  end

  for (genvar slot = 0; slot < OddSlots; slot++) begin : g_odd32
    assign odd_input[slot] = upper_group ? odd_upper_q[slot] : data_in[slot];
    tpz_rdo_odd_products #(
        .Points(32),
        .InW   (CoefW)
    ) u_odd (
        .value  (odd_input[slot]),
        .product(product32[slot])
    );
  end

  always_comb begin
    for (int k = 0; k < BeatElems; k++) begin
      for (int slot = 0; slot < OddSlots; slot++) begin
        if (upper_group) begin
          term32[k][slot] = signed_term(
            sum_t'(signed'(product32[slot][dct_odd_index(
              5, 2*slot+17, k
            )])),
            dct_negative(
              5, 2 * slot + 17, k)
          );
        end else begin
          term32[k][slot] = signed_term(
            sum_t'(signed'(product32[slot][dct_odd_index(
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
    for (int k = 0; k < BeatElems; k++) begin
      for (int part = 0; part < 2; part++) begin
        odd32_part_q[k][part] <= (term32[k][4*part] + term32[k][4*part+1])
            + (term32[k][4*part+2] + term32[k][4*part+3]);
      end
    end
  end

  // 8-point butterflies and the odd totals, with the rounding offset folded into
  // the even side so that every output below takes it exactly once. The ones
  // owed for inverted products join the same constants.
  logic [3:0] shift;
  sum_t rounding;

  always_comb begin
    if (ColumnPass) shift = 4'd7;
    else shift = tag_q[0].bit_depth_10 ? 4'd10 : 4'd12;
    rounding = sum_t'(1) <<< (shift - 4'd1);
  end

  sum_t [1:0][7:0] half_q;
  sum_t [7:0] odd16_q;
  sum_t [BeatElems-1:0] odd32_lower_q;
  logic [3:0] shift_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 4; k++) begin
        half_q[half][k] <= even_q[half][k] + odd_q[half][k] + (rounding + sum_t'(column_negatives(
            3, k
        )));
        half_q[half][7-k] <= even_q[half][k] - odd_q[half][k] + (rounding - sum_t'(column_negatives(
            3, k
        )));
      end
    end
    for (int k = 0; k < 8; k++) begin
      odd16_q[k] <= odd16_part_q[k][0] + odd16_part_q[k][1] + sum_t'(column_negatives(4, k));
    end
    for (int k = 0; k < BeatElems; k++) begin
      odd32_lower_q[k] <= odd32_part_q[k][0] + odd32_part_q[k][1] + sum_t'(column_negatives(5, k));
    end
    shift_q <= shift;
  end

  // Line values, then shift and clip
  function automatic coef_t clip16(input sum_t value);
    if (value > sum_t'(32767)) return 16'sh7fff;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return coef_t'(value);
  endfunction

  sum_t  [BeatElems-1:0] line_value;
  sum_t  [BeatElems-1:0] even32_q;
  sum_t  [BeatElems-1:0] odd32;
  coef_t [BeatElems-1:0] out_q;
  coef_t [BeatElems-1:0] upper_q;
  coef_t [BeatElems-1:0] upper_hold_q;

  always_comb begin
    line_value = '0;
    for (int k = 0; k < 8; k++) begin
      case (tag_q[1].log2_size)
        3'd3: begin
          line_value[k]   = half_q[0][k];
          line_value[8+k] = half_q[1][k];
        end
        default: begin
          line_value[k]    = half_q[0][k] + odd16_q[k];
          line_value[15-k] = half_q[0][k] - odd16_q[k];
        end
      endcase
    end
    for (int k = 0; k < BeatElems; k++) begin
      odd32[k] = odd32_lower_q[k] + odd32_part_q[k][0] + odd32_part_q[k][1];
    end
  end

  always_ff @(posedge clk) begin
    even32_q <= line_value;
    for (int k = 0; k < BeatElems; k++) begin
      if (tag_q[1].log2_size == 3'd5) out_q[k] <= clip16((even32_q[k] + odd32[k]) >>> shift_q);
      else out_q[k] <= clip16(line_value[k] >>> shift_q);
      upper_q[k] <= clip16((even32_q[15-k] - odd32[15-k]) >>> shift_q);
    end
    upper_hold_q <= upper_q;
  end

  // A 32-point line leaves one cycle later than the others, upper half second
  logic late;

  assign late = tag_q[TagStages-1].valid && tag_q[TagStages-1].log2_size == 3'd5;
  always_comb begin
    beat_out = late ? tag_q[TagStages-1] : tag_q[InvLatency-1];
    if (!late && tag_q[InvLatency-1].log2_size == 3'd5) beat_out.valid = 1'b0;
  end

  // The beat that leaves next cycle, for reads that must line up with it
  always_comb begin
    if (tag_q[TagStages-2].valid && tag_q[TagStages-2].log2_size == 3'd5) begin
      next_beat = tag_q[TagStages-2];
    end else begin
      next_beat = tag_q[InvLatency-2];
      if (tag_q[InvLatency-2].log2_size == 3'd5) next_beat.valid = 1'b0;
    end
  end
  assign data_out = (late && tag_q[TagStages-1].index[0]) ? upper_hold_q : out_q;

endmodule
