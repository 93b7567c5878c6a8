// One pass of the inverse transform on a beat of two 8-point lines, one 16-point
// line or half of a 32-point line. Sums stay at full precision until the last
// stage shifts and clips them to 16 bits.
// A 32-point line comes as its even coefficients and then its odd ones. We run
// the even beat through the 16-point unit and hold the result until the odd
// products are in, then hand out the two halves of the line.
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
  localparam int unsigned ProdW = 24;
  localparam int unsigned SumW = 32;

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

  // Even coefficients of a 16-point line feed the 8-point unit
  coef_t [1:0][7:0] line;

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      line[0][j] = (beat_in.log2_size >= 3'd4) ? data_in[2*j] : data_in[j];
      line[1][j] = data_in[8+j];
    end
  end

  // Constant products, summed in groups of four in the same cycle
  prod_t [1:0][3:0][3:0] prod_even;
  prod_t [1:0][3:0][3:0] prod_odd;
  prod_t [7:0][7:0] prod16;
  prod_t [15:0][15:0] prod32;

  for (genvar half = 0; half < 2; half++) begin : g_prod8
    for (genvar k = 0; k < 4; k++) begin : g_out
      for (genvar j = 0; j < 4; j++) begin : g_term
        localparam int EvenCoef = dct_coef(2, j, k);
        localparam int OddCoef = dct_coef(3, 2 * j + 1, k);
        always_comb begin
          prod_even[half][k][j] = prod_t'(line[half][2*j]) * prod_t'(EvenCoef);
          prod_odd[half][k][j]  = prod_t'(line[half][2*j+1]) * prod_t'(OddCoef);
        end
      end
    end
  end

  for (genvar k = 0; k < 8; k++) begin : g_prod16
    for (genvar j = 0; j < 8; j++) begin : g_term
      localparam int OddCoef = dct_coef(4, 2 * j + 1, k);
      always_comb begin
        prod16[k][j] = prod_t'(data_in[2*j+1]) * prod_t'(OddCoef);
      end
    end
  end

  for (genvar k = 0; k < 16; k++) begin : g_prod32
    for (genvar m = 0; m < 16; m++) begin : g_term
      localparam int OddCoef = dct_coef(5, 2 * m + 1, k);
      always_comb begin
        prod32[k][m] = prod_t'(data_in[m]) * prod_t'(OddCoef);
      end
    end
  end

  // Partial sums
  sum_t [ 1:0][3:0] even_q;
  sum_t [ 1:0][3:0] odd_q;
  sum_t [ 7:0][1:0] odd16_part_q;
  sum_t [15:0][3:0] odd32_part_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 4; k++) begin
        even_q[half][k] <= sum_t'(prod_even[half][k][0]) + sum_t'(prod_even[half][k][1])
            + sum_t'(prod_even[half][k][2]) + sum_t'(prod_even[half][k][3]);
        odd_q[half][k] <= sum_t'(prod_odd[half][k][0]) + sum_t'(prod_odd[half][k][1])
            + sum_t'(prod_odd[half][k][2]) + sum_t'(prod_odd[half][k][3]);
      end
    end
    for (int k = 0; k < 8; k++) begin
      for (int part = 0; part < 2; part++) begin
        odd16_part_q[k][part] <= sum_t'(prod16[k][4*part]) + sum_t'(prod16[k][4*part+1])
            + sum_t'(prod16[k][4*part+2]) + sum_t'(prod16[k][4*part+3]);
      end
    end
    for (int k = 0; k < 16; k++) begin
      for (int part = 0; part < 4; part++) begin
        odd32_part_q[k][part] <= sum_t'(prod32[k][4*part]) + sum_t'(prod32[k][4*part+1])
            + sum_t'(prod32[k][4*part+2]) + sum_t'(prod32[k][4*part+3]);
      end
    end
  end

  // 8-point butterflies and the odd totals, with the rounding offset folded into
  // the even side so that every output below takes it exactly once
  logic [3:0] shift;
  sum_t rounding;

  always_comb begin
    if (ColumnPass) shift = 4'd7;
    else shift = tag_q[0].bit_depth_10 ? 4'd10 : 4'd12;
    rounding = sum_t'(1) <<< (shift - 4'd1);
  end

  sum_t [1:0][7:0] half_q;
  sum_t [7:0] odd16_q;
  sum_t [15:0] odd32_q;
  logic [3:0] shift_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int k = 0; k < 4; k++) begin
        half_q[half][k]   <= even_q[half][k] + odd_q[half][k] + rounding;
        half_q[half][7-k] <= even_q[half][k] - odd_q[half][k] + rounding;
      end
    end
    for (int k = 0; k < 8; k++) odd16_q[k] <= odd16_part_q[k][0] + odd16_part_q[k][1];
    for (int k = 0; k < 16; k++) begin
      odd32_q[k] <= odd32_part_q[k][0] + odd32_part_q[k][1] + odd32_part_q[k][2]
          + odd32_part_q[k][3];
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
  end

  always_ff @(posedge clk) begin
    even32_q <= line_value;
    for (int k = 0; k < BeatElems; k++) begin
      if (tag_q[1].log2_size == 3'd5) begin
        out_q[k]   <= clip16((even32_q[k] + odd32_q[k]) >>> shift_q);
        upper_q[k] <= clip16((even32_q[15-k] - odd32_q[15-k]) >>> shift_q);
      end else begin
        out_q[k]   <= clip16(line_value[k] >>> shift_q);
        upper_q[k] <= '0;
      end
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
