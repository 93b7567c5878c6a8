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
    output beat_t                 next_beat,
    output coef_t [BeatElems-1:0] data_out
);

  // Residuals of 10-bit samples fit in 11 bits. The forward passes only cut
  // their sums to 16 bits after the shift, so they are formed modulo 2^19 and
  // 2^24. Inverse sums stay within 25 bits.
  localparam int unsigned ResidualW = 11;

  // Element (r, c) moves to (c, r)
  function automatic coef_t [BeatElems-1:0] turn(input coef_t [BeatElems-1:0] block);
    coef_t [BeatElems-1:0] turned;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) turned[4*c+r] = block[4*r+c];
    end
    return turned;
  endfunction

  beat_t tag_q[2];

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
  coef_t [BeatElems-1:0] first;
  coef_t [BeatElems-1:0] first_q;
  coef_t [BeatElems-1:0] second;
  coef_t [BeatElems-1:0] second_q;

  if (Inverse) begin : g_inverse
    tpz_rdo_short_pass #(
        .Inverse(1'b1),
        .InW    (CoefW),
        .SumW   (25),
        .Shift8 (7),
        .Shift10(7),
        .Clip   (1'b1)
    ) u_first (
        .line_in     (data_in),
        .dst         (beat_in.dst),
        .bit_depth_10(beat_in.bit_depth_10),
        .line_out    (first)
    );

    tpz_rdo_short_pass #(
        .Inverse(1'b1),
        .InW    (CoefW),
        .SumW   (25),
        .Shift8 (12),
        .Shift10(10),
        .Clip   (1'b0)
    ) u_second (
        .line_in     (turn(first_q)),
        .dst         (tag_q[0].dst),
        .bit_depth_10(tag_q[0].bit_depth_10),
        .line_out    (second)
    );
  end else begin : g_forward
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the low bits of a residual carry information
    coef_t [BeatElems-1:0] residual;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BeatElems-1:0][ResidualW-1:0] residual_low;

    assign residual = data_in;

    always_comb begin
      for (int e = 0; e < BeatElems; e++) residual_low[e] = residual[e][ResidualW-1:0];
    end

    tpz_rdo_short_pass #(
        .Inverse(1'b0),
        .InW    (ResidualW),
        .SumW   (19),
        .Shift8 (1),
        .Shift10(3),
        .Clip   (1'b0)
    ) u_first (
        .line_in     (residual_low),
        .dst         (beat_in.dst),
        .bit_depth_10(beat_in.bit_depth_10),
        .line_out    (first)
    );

    tpz_rdo_short_pass #(
        .Inverse(1'b0),
        .InW    (CoefW),
        .SumW   (24),
        .Shift8 (8),
        .Shift10(8),
        .Clip   (1'b0)
    ) u_second (
        .line_in     (turn(first_q)),
        .dst         (tag_q[0].dst),
        .bit_depth_10(tag_q[0].bit_depth_10),
        .line_out    (second)
    );
  end

  always_ff @(posedge clk) begin
    first_q  <= first;
    second_q <= second;
  end

  assign beat_out  = tag_q[1];
  assign next_beat = tag_q[0];
  assign data_out  = second_q;

endmodule
