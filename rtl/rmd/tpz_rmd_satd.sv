// Hadamard SATD of one block, fed one residual row per beat
//
// Each row is transformed horizontally as it arrives and folded into the
// vertical transform by signed accumulation, so no transpose buffer is needed.
// When the last row of a strip of 8x8 blocks (4x4 blocks for a 4x4 PU) is in,
// the coefficients are summed in absolute value over four pipeline stages and
// added to the block total, which is reported after the block's last row.
module tpz_rmd_satd
  import tpz_pkg::*;
#(
    parameter  int unsigned SatdW  = 24,
    localparam int unsigned ResidW = SampleW + 1,
    localparam int unsigned RowW   = SrcWordSamples
) (
    input logic clk,
    input logic rst_n,

    input logic                               res_valid,
    input logic        [     4:0]             res_index,
    input logic                               res_last,
    input logic signed [RowW-1:0][ResidW-1:0] res_row,
    input logic        [     2:0]             log2_size,

    output logic             satd_valid,
    output logic [SatdW-1:0] satd
);

  localparam int unsigned HorW = ResidW + 3;
  localparam int unsigned CoefW = HorW + 4;
  localparam int unsigned PartW = CoefW + 2;
  localparam int unsigned ColW = PartW + 3;
  localparam int unsigned BlockW = ColW;
  localparam int unsigned Groups = RowW / 4;

  function automatic logic signed [3:0][HorW-1:0] hadamard4(input logic signed [3:0][HorW-1:0] x);
    logic signed [3:0][HorW-1:0] s;
    logic signed [3:0][HorW-1:0] t;
    s[0] = x[0] + x[2];
    s[1] = x[1] + x[3];
    s[2] = x[0] - x[2];
    s[3] = x[1] - x[3];
    t[0] = s[0] + s[1];
    t[1] = s[0] - s[1];
    t[2] = s[2] + s[3];
    t[3] = s[2] - s[3];
    return t;
  endfunction

  function automatic logic signed [7:0][HorW-1:0] hadamard8(input logic signed [7:0][HorW-1:0] x);
    logic signed [3:0][HorW-1:0] low;
    logic signed [3:0][HorW-1:0] high;
    for (int i = 0; i < 4; i++) begin
      low[i]  = x[i] + x[i+4];
      high[i] = x[i] - x[i+4];
    end
    return {hadamard4(high), hadamard4(low)};
  endfunction

  // Horizontal transform
  logic small_blocks;
  logic h_valid;
  logic h_last;
  logic h_first;
  logic [2:0] h_phase;
  logic signed [RowW-1:0][HorW-1:0] h_row;

  assign small_blocks = log2_size == 3'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) h_valid <= 1'b0;
    else h_valid <= res_valid;
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      logic signed [RowW-1:0][HorW-1:0] wide;
      for (int c = 0; c < RowW; c++) wide[c] = HorW'($signed(res_row[c]));
      for (int s = 0; s < RowW / 8; s++) begin
        if (small_blocks) begin
          h_row[s*8+:4]   <= hadamard4(wide[s*8+:4]);
          h_row[s*8+4+:4] <= hadamard4(wide[s*8+4+:4]);
        end else begin
          h_row[s*8+:8] <= hadamard8(wide[s*8+:8]);
        end
      end
      h_phase <= small_blocks ? {1'b0, res_index[1:0]} : res_index[2:0];
      h_last  <= res_last;
      h_first <= res_index == '0;
    end
  end

  // Vertical transform by accumulation
  logic signed [7:0][RowW-1:0][CoefW-1:0] coef;
  logic strip_done;
  logic strip_last;
  logic strip_first;

  always_ff @(posedge clk) begin
    if (!rst_n) strip_done <= 1'b0;
    else strip_done <= h_valid && (h_phase == (small_blocks ? 3'd3 : 3'd7));
  end

  always_ff @(posedge clk) begin
    if (h_valid) begin
      for (int k = 0; k < 8; k++) begin
        for (int c = 0; c < RowW; c++) begin
          logic signed [CoefW-1:0] base;
          logic signed [CoefW-1:0] term;
          base = (h_phase == '0) ? '0 : coef[k][c];
          term = CoefW'($signed(h_row[c]));
          if (small_blocks && k >= 4) coef[k][c] <= '0;
          else if (^(3'(k) & h_phase)) coef[k][c] <= base - term;
          else coef[k][c] <= base + term;
        end
      end
      strip_last <= h_last;
      if (h_phase == '0) strip_first <= h_first;
    end
  end

  // Absolute sums of four columns
  logic a_valid;
  logic a_last;
  logic a_first;
  logic [7:0][Groups-1:0][PartW-1:0] part;

  function automatic logic [CoefW-1:0] magnitude(input logic signed [CoefW-1:0] value);
    return value[CoefW-1] ? CoefW'(-value) : CoefW'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= strip_done;
  end

  always_ff @(posedge clk) begin
    if (strip_done) begin
      for (int k = 0; k < 8; k++) begin
        for (int g = 0; g < Groups; g++) begin
          part[k][g] <= (PartW'(magnitude(coef[k][4*g])) + PartW'(magnitude(coef[k][4*g+1]))) +
              (PartW'(magnitude(coef[k][4*g+2])) + PartW'(magnitude(coef[k][4*g+3])));
        end
      end
      a_last  <= strip_last;
      a_first <= strip_first;
    end
  end

  // Column group sums
  logic b_valid;
  logic b_last;
  logic b_first;
  logic [Groups-1:0][ColW-1:0] column;

  always_ff @(posedge clk) begin
    if (!rst_n) b_valid <= 1'b0;
    else b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      for (int g = 0; g < Groups; g++) begin
        column[g] <= ((ColW'(part[0][g]) + ColW'(part[1][g])) + (ColW'(part[2][g]) + ColW'(part[3][g])))
            + ((ColW'(part[4][g]) + ColW'(part[5][g])) + (ColW'(part[6][g]) + ColW'(part[7][g])));
      end
      b_last  <= a_last;
      b_first <= a_first;
    end
  end

  // Per-block rounding
  logic c_valid;
  logic c_last;
  logic c_first;
  logic [Groups-1:0][BlockW-1:0] block;

  always_ff @(posedge clk) begin
    if (!rst_n) c_valid <= 1'b0;
    else c_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      for (int g = 0; g < Groups; g++) begin
        if (small_blocks) block[g] <= (column[g] + BlockW'(1)) >> 1;
        else if (g < Groups / 2) begin
          block[g] <= (column[2*g] + column[2*g+1] + BlockW'(2)) >> 2;
        end else block[g] <= '0;
      end
      c_last  <= b_last;
      c_first <= b_first;
    end
  end

  // Strip sum and block total
  logic d_valid;
  logic d_last;
  logic d_first;
  logic [SatdW-1:0] strip_sum;
  logic [SatdW-1:0] total;

  always_ff @(posedge clk) begin
    if (!rst_n) d_valid <= 1'b0;
    else d_valid <= c_valid;
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      strip_sum <= ((SatdW'(block[0]) + SatdW'(block[1])) + (SatdW'(block[2]) + SatdW'(block[3])))
          + ((SatdW'(block[4]) + SatdW'(block[5])) + (SatdW'(block[6]) + SatdW'(block[7])));
      d_last <= c_last;
      d_first <= c_first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) satd_valid <= 1'b0;
    else satd_valid <= d_valid && d_last;
  end

  always_ff @(posedge clk) begin
    if (d_valid) total <= (d_first ? '0 : total) + strip_sum;
  end

  assign satd = total;

endmodule
