// Both passes of a 4x4 transform (DCT, or DST for luma) on its single beat, one
// pass a cycle. A 4x4 block needs no transposer because its beat already holds
// the whole block, so the turn between the passes is plain wiring. The forward
// unit takes residual rows and hands out coefficient columns like the column
// pass, and the inverse unit takes those columns and hands out residual rows.
module tpz_rdo_short
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit Inverse = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  beat_t                 beat_in,
    input  coef_t [BeatElems-1:0] data_in,
    output beat_t                 beat_out,
    output logic                  next_valid,
    output coef_t [BeatElems-1:0] data_out
);

  // Sums of four products of a 16-bit value by at most 90 stay within 25 bits
  localparam int unsigned SumW = 26;

  typedef logic signed [SumW-1:0] sum_t;

  function automatic coef_t clip16(input sum_t value);
    if (value > sum_t'(32767)) return 16'sh7fff;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return coef_t'(value);
  endfunction

  // Butterflies of one line of four, the even and odd halves of the DCT and
  // the three shared sums of the DST. They give exactly the sums of the
  // matrix products, in a quarter of the adders.
  function automatic sum_t [3:0] dct_line(input sum_t [3:0] x);
    sum_t [3:0] y;
    if (Inverse) begin
      sum_t even0;
      sum_t even1;
      sum_t odd0;
      sum_t odd1;
      even0 = 64 * (x[0] + x[2]);
      even1 = 64 * (x[0] - x[2]);
      odd0 = 83 * x[1] + 36 * x[3];
      odd1 = 36 * x[1] - 83 * x[3];
      y[0] = even0 + odd0;
      y[1] = even1 + odd1;
      y[2] = even1 - odd1;
      y[3] = even0 - odd0;
    end else begin
      sum_t even0;
      sum_t even1;
      sum_t odd0;
      sum_t odd1;
      even0 = x[0] + x[3];
      even1 = x[1] + x[2];
      odd0 = x[0] - x[3];
      odd1 = x[1] - x[2];
      y[0] = 64 * (even0 + even1);
      y[1] = 83 * odd0 + 36 * odd1;
      y[2] = 64 * (even0 - even1);
      y[3] = 36 * odd0 - 83 * odd1;
    end
    return y;
  endfunction

  function automatic sum_t [3:0] dst_line(input sum_t [3:0] x);
    sum_t [3:0] y;
    sum_t c0;
    sum_t c1;
    sum_t c2;
    sum_t c3;
    if (Inverse) begin
      c0 = x[0] + x[2];
      c1 = x[2] + x[3];
      c2 = x[0] - x[3];
      c3 = 74 * x[1];
      y[0] = 29 * c0 + 55 * c1 + c3;
      y[1] = 55 * c2 - 29 * c1 + c3;
      y[2] = 74 * (x[0] - x[2] + x[3]);
      y[3] = 55 * c0 + 29 * c2 - c3;
    end else begin
      c0 = x[0] + x[3];
      c1 = x[1] + x[3];
      c2 = x[0] - x[1];
      c3 = 74 * x[2];
      y[0] = 29 * c0 + 55 * c1 + c3;
      y[1] = 74 * (x[0] + x[1] - x[3]);
      y[2] = 29 * c2 + 55 * c0 - c3;
      y[3] = 55 * c2 - 29 * c1 + c3;
    end
    return y;
  endfunction

  // One pass on four lines of four. Line l is elements 4l .. 4l+3 of the input,
  // and output element 4l+j is coefficient j of line l (forward) or sample j of
  // line l (inverse). Sums are rounded, shifted and then cut or clipped to 16 bits.
  function automatic coef_t [BeatElems-1:0] transform_lines(
      input coef_t [BeatElems-1:0] line_in, input logic dst, input logic [3:0] shift,
      input logic clip);
    coef_t [BeatElems-1:0] line_out;
    sum_t rounding;
    rounding = sum_t'(1) <<< (shift - 4'd1);
    for (int l = 0; l < 4; l++) begin
      sum_t [3:0] x;
      sum_t [3:0] y;
      for (int i = 0; i < 4; i++) x[i] = sum_t'(line_in[4*l+i]);
      y = dst ? dst_line(x) : dct_line(x);
      for (int j = 0; j < 4; j++) begin
        sum_t sum;
        sum = y[j] + rounding;
        line_out[4*l+j] = clip ? clip16(sum >>> shift) : coef_t'(sum >>> shift);
      end
    end
    return line_out;
  endfunction

  // Element (r, c) moves to (c, r)
  function automatic coef_t [BeatElems-1:0] turn(input coef_t [BeatElems-1:0] block);
    coef_t [BeatElems-1:0] turned;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) turned[4*c+r] = block[4*r+c];
    end
    return turned;
  endfunction

  // Shifts of the two passes
  logic [3:0] first_shift;
  logic [3:0] second_shift;
  beat_t tag_q[2];

  always_comb begin
    if (Inverse) begin
      first_shift  = 4'd7;
      second_shift = tag_q[0].bit_depth_10 ? 4'd10 : 4'd12;
    end else begin
      first_shift  = beat_in.bit_depth_10 ? 4'd3 : 4'd1;
      second_shift = 4'd8;
    end
  end

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q[0] <= '0;
      tag_q[1] <= '0;
    end else begin
      tag_q[0] <= beat_in;
      tag_q[1] <= tag_q[0];
    end
  end

  // First pass on the lines as they come, second on the turned block
  coef_t [BeatElems-1:0] first_q;
  coef_t [BeatElems-1:0] second_q;

  always_ff @(posedge clk) begin
    first_q  <= transform_lines(data_in, beat_in.dst, first_shift, Inverse);
    second_q <= transform_lines(turn(first_q), tag_q[0].dst, second_shift, Inverse);
  end

  assign beat_out = tag_q[1];
  assign next_valid = tag_q[0].valid;
  assign data_out = second_q;

endmodule
