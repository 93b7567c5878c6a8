// Final luma modes of the CTU at 4x4 granularity, for the most probable modes
module tpz_tree_modes
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctu_start,
    input logic ctu_end,
    input logic left_ctu,

    // Fill of a decided CU, one mode per quadrant for NxN
    input logic                  fill_valid,
    input logic [3:0]            fill_x4,
    input logic [3:0]            fill_y4,
    input logic [2:0]            fill_log2,
    input logic [3:0][ModeW-1:0] fill_mode,

    // Left and above candidates of the PU at a 4x4 position
    input  logic  [3:0] pu_x4,
    input  logic  [3:0] pu_y4,
    output mode_t       left_mode,
    output mode_t       above_mode
);

  mode_t [15:0][15:0] mode_map;
  mode_t [15:0] left_column;
  logic left_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_valid <= 1'b0;
    end else if (ctu_start) begin
      left_valid <= left_ctu;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          logic [4:0] dx;
          logic [4:0] dy;
          logic [4:0] span;
          dx   = 5'(x) - {1'b0, fill_x4};
          dy   = 5'(y) - {1'b0, fill_y4};
          span = 5'd1 << (fill_log2 - 3'd2);
          if (!dx[4] && !dy[4] && dx < span && dy < span) begin
            mode_map[y][x] <= fill_mode[{dy>=(span>>1), dx>=(span>>1)}];
          end
        end
      end
    end
    if (ctu_end) begin
      for (int y = 0; y < 16; y++) left_column[y] <= mode_map[y][15];
    end
  end

  // A neighbour off the CTU is DC, except the left CTU's column
  always_comb begin
    if (pu_x4 != 4'd0) left_mode = mode_map[pu_y4][pu_x4-4'd1];
    else if (left_valid) left_mode = left_column[pu_y4];
    else left_mode = ModeDc;
    above_mode = pu_y4 != 4'd0 ? mode_map[pu_y4-4'd1][pu_x4] : ModeDc;
  end

endmodule
