// Roberts-cross gradients of four downsampled luma positions per beat
//
// Each beat takes four horizontally adjacent positions of one row, with the
// row below, and returns their magnitudes and direction bins three cycles
// later. The bin is the angular mode whose edge direction is nearest to the
// one perpendicular to the gradient, found by counting the bin boundaries the
// gradient slope passes. The boundaries are compared as cross products, so no
// division is needed.
module tpz_pre_grad
  import tpz_pkg::*;
#(
    localparam int unsigned Lanes = 4,
    localparam int unsigned MagW  = SampleW + 2
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input sample_t [Lanes:0] in_top,
    input sample_t [Lanes:0] in_bottom,

    output logic                        out_valid,
    output logic  [Lanes-1:0][MagW-1:0] out_magnitude,
    output mode_t [Lanes-1:0]           out_mode
);

  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned DirW = SampleW + 2;
  localparam int unsigned CrossW = DirW + 8;
  localparam int unsigned Boundaries = 16;

  // Bin boundaries as twice the intraPredAngle midpoints, horizontal class
  localparam int Boundary[Boundaries] = '{
      58,
      47,
      38,
      30,
      22,
      14,
      7,
      2,
      -2,
      -7,
      -14,
      -22,
      -30,
      -38,
      -47,
      -58
  };

  // Stage 1: Roberts cross
  logic s1_valid;
  logic [Lanes-1:0][MagW-1:0] s1_magnitude;
  logic signed [Lanes-1:0][DirW-1:0] s1_gx;
  logic signed [Lanes-1:0][DirW-1:0] s1_gy;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int l = 0; l < Lanes; l++) begin
        logic signed [DiffW-1:0] diag;
        logic signed [DiffW-1:0] anti;
        logic [DiffW-1:0] diag_abs;
        logic [DiffW-1:0] anti_abs;
        diag = $signed({1'b0, in_top[l]}) - $signed({1'b0, in_bottom[l+1]});
        anti = $signed({1'b0, in_top[l+1]}) - $signed({1'b0, in_bottom[l]});
        diag_abs = diag[DiffW-1] ? DiffW'(-diag) : DiffW'(diag);
        anti_abs = anti[DiffW-1] ? DiffW'(-anti) : DiffW'(anti);
        s1_magnitude[l] <= MagW'(diag_abs) + MagW'(anti_abs);
        s1_gx[l] <= DirW'(anti) - DirW'(diag);
        s1_gy[l] <= -(DirW'(anti) + DirW'(diag));
      end
    end
  end

  // Stage 2: class, slope numerator and denominator
  logic s2_valid;
  logic [Lanes-1:0][MagW-1:0] s2_magnitude;
  logic [Lanes-1:0] s2_vertical;
  logic signed [Lanes-1:0][DirW-1:0] s2_num;
  logic [Lanes-1:0][DirW-1:0] s2_den;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int l = 0; l < Lanes; l++) begin
        logic signed [DirW-1:0] gx;
        logic signed [DirW-1:0] gy;
        logic [DirW-1:0] gx_abs;
        logic [DirW-1:0] gy_abs;
        gx = $signed(s1_gx[l]);
        gy = $signed(s1_gy[l]);
        gx_abs = gx[DirW-1] ? DirW'(-gx) : DirW'(gx);
        gy_abs = gy[DirW-1] ? DirW'(-gy) : DirW'(gy);
        if (gx_abs <= gy_abs) begin
          s2_vertical[l] <= 1'b0;
          s2_num[l] <= gy[DirW-1] ? -gx : gx;
          s2_den[l] <= gy_abs;
        end else begin
          s2_vertical[l] <= 1'b1;
          s2_num[l] <= gx[DirW-1] ? gy : -gy;
          s2_den[l] <= gx_abs;
        end
      end
      s2_magnitude <= s1_magnitude;
    end
  end

  // Stage 3: boundaries passed
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      for (int l = 0; l < Lanes; l++) begin
        logic signed [CrossW-1:0] slope;
        logic [4:0] passed;
        slope  = CrossW'($signed(s2_num[l])) <<< 6;
        passed = '0;
        for (int k = 0; k < Boundaries; k++) begin
          logic signed [CrossW-1:0] bound;
          bound  = CrossW'(Boundary[k]) * $signed({1'b0, s2_den[l]});
          passed = passed + 5'(slope < bound);
        end
        out_mode[l] <= (s2_vertical[l] ? 6'd18 : 6'd2) + ModeW'(passed);
      end
      out_magnitude <= s2_magnitude;
    end
  end

endmodule
