// Reference availability of one luma block in units of four samples, in scan
// order: 16 left units bottom-up, the corner and 16 above units
module tpz_rmd_avail
  import tpz_pkg::*;
(
    input  logic [         3:0] x4,
    input  logic [         3:0] y4,
    input  logic [         2:0] log2_size,
    input  logic [   CtuXW-1:0] ctu_x,
    input  logic [   CtuYW-1:0] ctu_y,
    input  logic [  WidthW-1:0] width,
    input  logic [ HeightW-1:0] height,
    output logic [RefUnits-1:0] avail
);

  localparam int unsigned SideUnits = (RefUnits - 1) / 2;
  localparam int unsigned UnitW = 5;

  function automatic logic [7:0] zscan(input logic [3:0] bx, input logic [3:0] by);
    return {by[3], bx[3], by[2], bx[2], by[1], bx[1], by[0], bx[0]};
  endfunction

  // Availability per 4-sample unit
  logic [SideUnits-1:0] left_unit;
  logic [SideUnits-1:0] above_unit;
  logic corner;
  logic [7:0] own_z;
  logic [WidthW-1:0] ctu_x0;
  logic [HeightW-1:0] ctu_y0;
  logic [UnitW-1:0] unit_count;

  always_comb begin
    own_z = zscan(x4, y4);
    ctu_x0 = WidthW'({ctu_x, 6'd0});
    ctu_y0 = HeightW'({ctu_y, 6'd0});
    unit_count = UnitW'(2 << (log2_size - 3'd2));

    for (int u = 0; u < SideUnits; u++) begin
      logic [UnitW-1:0] by;
      logic [UnitW-1:0] bx;
      logic row_inside;
      logic col_inside;

      // Left column, rows y .. y + 2N - 1
      by = UnitW'(y4) + UnitW'(u);
      row_inside = (HeightW'(ctu_y0) + HeightW'({by, 2'b00})) < height;
      if (UnitW'(u) >= unit_count || by[4]) left_unit[u] = 1'b0;
      else if (x4 == '0) left_unit[u] = (ctu_x != '0) && row_inside;
      else left_unit[u] = (zscan(x4 - 4'd1, by[3:0]) < own_z) && row_inside;

      // Above row, columns x .. x + 2N - 1
      bx = UnitW'(x4) + UnitW'(u);
      col_inside = (ctu_x0 + WidthW'({bx, 2'b00})) < width;
      if (UnitW'(u) >= unit_count) above_unit[u] = 1'b0;
      else if (y4 == '0) above_unit[u] = (ctu_y != '0) && col_inside;
      else if (bx[4]) above_unit[u] = 1'b0;
      else above_unit[u] = (zscan(bx[3:0], y4 - 4'd1) < own_z) && col_inside;
    end

    corner = (ctu_x != '0 || x4 != '0) && (ctu_y != '0 || y4 != '0);
  end

  // Units past the block are never available, so the order does not depend
  // on the block size
  always_comb begin
    avail[SideUnits] = corner;
    for (int u = 0; u < SideUnits; u++) begin
      avail[SideUnits-1-u] = left_unit[u];
      avail[SideUnits+1+u] = above_unit[u];
    end
  end

endmodule
