// PU walk of the rough search: depth by depth, z-scan order inside a depth
//
// We step through every PU of depths 0 to 4 at one per cycle and emit the
// blocks of those the search covers, a 64x64 PU as its four 32x32 quadrants.
// The four 4x4 PUs of an 8x8 CU go out as one block, named by the first of
// them, which the gather splits again. Whether a PU is searched depends only
// on the picture size and the depth limits, so the walk can run ahead of the
// scoring side.
module tpz_rmd_walk
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               start,
    input logic [  CtuXW-1:0] ctu_x,
    input logic [  CtuYW-1:0] ctu_y,
    input logic [ WidthW-1:0] width,
    input logic [HeightW-1:0] height,
    input logic [ DepthW-1:0] depth_min,
    input logic [ DepthW-1:0] depth_max,

    output logic   block_valid,
    input  logic   block_ready,
    output block_t block
);

  logic running;
  logic [DepthW-1:0] depth;
  logic [PuKW-1:0] pu_k;
  logic [1:0] quadrant;

  // Geometry of the PU under the cursor
  logic [7:0] z_first;
  logic [3:0] x4;
  logic [3:0] y4;
  logic [6:0] size;
  logic [PuKW-1:0] last_k;
  logic self_inside;
  logic parent_inside;
  logic cu8_inside;
  logic searched;

  function automatic logic fits(input logic [CtuXW-1:0] cx, input logic [CtuYW-1:0] cy,
                                input logic [3:0] bx4, input logic [3:0] by4,
                                input logic [6:0] side, input logic [WidthW-1:0] w,
                                input logic [HeightW-1:0] h);
    logic [ WidthW:0] right;
    logic [HeightW:0] bottom;
    right  = (WidthW + 1)'({cx, 6'd0}) + (WidthW + 1)'({bx4, 2'b00}) + (WidthW + 1)'(side);
    bottom = (HeightW + 1)'({cy, 6'd0}) + (HeightW + 1)'({by4, 2'b00}) + (HeightW + 1)'(side);
    return right <= (WidthW + 1)'(w) && bottom <= (HeightW + 1)'(h);
  endfunction

  always_comb begin
    case (depth)
      3'd0: z_first = '0;
      3'd1: z_first = {pu_k[1:0], 6'd0};
      3'd2: z_first = {pu_k[3:0], 4'd0};
      3'd3: z_first = {pu_k[5:0], 2'd0};
      default: z_first = pu_k;
    endcase
    x4 = {z_first[6], z_first[4], z_first[2], z_first[0]};
    y4 = {z_first[7], z_first[5], z_first[3], z_first[1]};
    size = (depth == 3'd4) ? 7'd4 : 7'(7'd64 >> depth);
    last_k = (depth == 3'd4) ? 8'd252 : PuKW'((1 << (2 * depth)) - 1);

    self_inside = fits(ctu_x, ctu_y, x4, y4, size, width, height);
    parent_inside = fits(
      ctu_x,
      ctu_y,
      x4 & ~4'(size[6:1] - 7'd1),
      y4 & ~4'(size[6:1] - 7'd1),
      {
        size[5:0], 1'b0
      },
      width,
      height
    );
    cu8_inside = fits(ctu_x, ctu_y, {x4[3:1], 1'b0}, {y4[3:1], 1'b0}, 7'd8, width, height);

    // A CU below depth 0 is reached when its parent explores its split, which
    // an inside parent does only above DEPTH_MAX and a crossing parent always
    if (depth == 3'd4) searched = cu8_inside && depth_max == 3'd4;
    else begin
      searched = self_inside && depth >= depth_min
          && (depth == 3'd0 || (depth - 3'd1) < depth_max || !parent_inside);
    end
  end

  // A depth without searched PUs is passed over in one step: above DEPTH_MIN,
  // 4x4 without NxN, and below DEPTH_MAX in a CTU wholly inside the picture
  logic ctu_inside;
  logic depth_empty;

  assign ctu_inside = fits(ctu_x, ctu_y, 4'd0, 4'd0, 7'd64, width, height);
  assign depth_empty = depth < depth_min || (depth == 3'd4 && depth_max != 3'd4)
      || (depth > depth_max && ctu_inside);

  // Emitted block
  logic at_end;

  assign at_end = depth > 3'(MaxDepth);

  always_comb begin
    block = '0;
    block.depth = depth;
    block.pu_k = pu_k;
    block.finish = at_end;
    if (depth == 3'd0) begin
      block.x4 = {quadrant[0], 3'd0};
      block.y4 = {quadrant[1], 3'd0};
      block.log2_size = 3'd5;
      block.first = quadrant == 2'd0;
      block.last = quadrant == 2'd3;
    end else begin
      block.x4 = x4;
      block.y4 = y4;
      block.log2_size = (depth == 3'd4) ? 3'd2 : 3'(3'd6 - depth);
      block.first = 1'b1;
      block.last = 1'b1;
    end
  end

  assign block_valid = running && (at_end || searched);

  // Cursor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      depth <= '0;
      pu_k <= '0;
      quadrant <= '0;
    end else if (start) begin
      running <= 1'b1;
      depth <= '0;
      pu_k <= '0;
      quadrant <= '0;
    end else if (running) begin
      if (at_end) begin
        if (block_ready) running <= 1'b0;
      end else if (depth_empty) begin
        depth <= depth + 3'd1;
        pu_k  <= '0;
      end else if (!searched || block_ready) begin
        if (searched && depth == 3'd0 && quadrant != 2'd3) quadrant <= quadrant + 2'd1;
        else if (pu_k == last_k) begin
          depth <= depth + 3'd1;
          pu_k  <= '0;
        end else pu_k <= pu_k + ((depth == 3'd4) ? PuKW'(4) : PuKW'(1));
      end
    end
  end

endmodule
