// 35-mode luma predictor of the rough search, one 32-sample beat per cycle
//
// A beat holds 32 consecutive samples of the block in raster order, so a 32x32
// block takes one row per beat, and a 4x4 beat holds the block twice with two
// modes. The first stage picks the plain or smoothed references and projects
// them once per mode into a straight line, mirrored for horizontal modes so
// that both directions index it the same way. Every slot of eight lanes then
// reads at most eight neighbouring line samples, so it cuts a window of nine
// from the line with one shifter and each lane picks its pair from the window
// by a small offset. The last stage blends the pair and subtracts the
// prediction from the original beat.
module tpz_rmd_pred
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      in_valid,
    input cand_tag_t in_tag,
    input cref_t     plain,
    input cref_t     smooth,
    input sample_t   dc,
    input logic      bit_depth_10,

    output logic                      orig_rd_en,
    output logic          [BeatW+1:0] orig_rd_addr,
    input  beat_samples_t             orig_rd_data,

    output logic        res_valid,
    output cand_tag_t   res_tag,
    output beat_resid_t res
);

  localparam int unsigned PosW = 8;
  localparam int unsigned PlanarW = SampleW + 8;
  localparam int unsigned EdgeW = SampleW + 3;

  localparam int Angle[35] = '{
      0,
      0,
      32,
      26,
      21,
      17,
      13,
      9,
      5,
      2,
      0,
      -2,
      -5,
      -9,
      -13,
      -17,
      -21,
      -26,
      -32,
      -26,
      -21,
      -17,
      -13,
      -9,
      -5,
      -2,
      0,
      2,
      5,
      9,
      13,
      17,
      21,
      26,
      32
  };

  // Magnitude of invAngle for modes 11 to 25
  localparam int InvAngle[15] = '{
      4096,
      1638,
      910,
      630,
      482,
      390,
      315,
      256,
      315,
      390,
      482,
      630,
      910,
      1638,
      4096
  };

  typedef enum logic [1:0] {
    KindAngular,
    KindPlanar,
    KindDc
  } kind_e;

  // Stage 1: reference selection, line and lane positions
  mode_t mode;
  logic vertical;
  logic filter_on;
  cref_t refs;
  cref_t mirrored;
  sample_t [31:0] left_column;

  assign mode = in_tag.mode;
  assign vertical = mode >= 6'd18;

  always_comb begin
    logic [ModeW-1:0] dist_ver;
    logic [ModeW-1:0] dist_hor;
    logic [ModeW-1:0] min_dist;
    dist_ver = (mode > ModeVer) ? mode - ModeVer : ModeVer - mode;
    dist_hor = (mode > ModeHor) ? mode - ModeHor : ModeHor - mode;
    min_dist = (dist_ver < dist_hor) ? dist_ver : dist_hor;
    case (in_tag.log2_size)
      3'd3: filter_on = min_dist > 6'd7;
      3'd4: filter_on = min_dist > 6'd1;
      3'd5: filter_on = min_dist > 6'd0;
      default: filter_on = 1'b0;
    endcase
    if (mode == ModeDc) filter_on = 1'b0;

    refs = filter_on ? smooth : plain;
    for (int o = 0; o < CrefCount; o++) mirrored[o] = refs[CrefCount-1-o];
    for (int y = 0; y < 32; y++) left_column[y] = refs[CrefCorner-1-y];
  end

  // The second mode of a 4x4 pair has its own short line, k = -4 .. 8, which
  // takes the place of line entries 28 to 40 in the lanes of that mode
  localparam int unsigned PairLineCount = 13;
  localparam int unsigned PairLineZero = 4;
  localparam int unsigned PairLineBase = LineZero - PairLineZero;

  // Four lanes share a row in every block size
  localparam int unsigned RowGroups = Lanes / 4;

  // Reference index of line entry -k in mode m, a constant of the unrolled
  // loops so that each entry is a plain multiplexer over the modes
  function automatic int projection(input int k, input int m, input int limit);
    int t;
    t = (k * InvAngle[m-11] + 128) >> 8;
    return (t > limit) ? limit : t;
  endfunction

  // Lane l of group g sits in column 4 * b + l of its block
  function automatic logic [2:0] group_base(input int g, input logic [2:0] log2_size);
    case (log2_size)
      3'd2: return 3'd0;
      3'd3: return 3'(g % 2);
      3'd4: return 3'(g % 4);
      default: return 3'(g);
    endcase
  endfunction

  function automatic kind_e kind_of(input mode_t value);
    if (value == ModePlanar) return KindPlanar;
    if (value == ModeDc) return KindDc;
    return KindAngular;
  endfunction

  logic s1_valid;
  cand_tag_t s1_tag;
  kind_e [1:0] s1_kind;
  logic [LineCount-1:0][SampleW-1:0] s1_line;
  logic [PairLineCount-1:0][SampleW-1:0] s1_pair_line;
  logic [RowGroups-1:0] s1_second;
  logic [Lanes-1:0][PosW-1:0] s1_pos;
  logic [Lanes-1:0][4:0] s1_frac;
  sample_t [RowGroups-1:0] s1_left;
  sample_t [Lanes-1:0] s1_top;
  logic [RowGroups-1:0][4:0] s1_y;
  sample_t s1_corner;
  sample_t s1_left0;
  sample_t s1_top0;
  sample_t s1_left_n;
  sample_t s1_top_n;
  sample_t s1_dc;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      cref_t main_refs;
      cref_t pair_refs;
      logic  pair_vertical;
      main_refs = vertical ? refs : mirrored;
      pair_vertical = in_tag.pair_mode >= 6'd18;
      pair_refs = pair_vertical ? plain : mirrored;
      s1_tag <= in_tag;
      s1_kind[0] <= kind_of(mode);
      s1_kind[1] <= kind_of(in_tag.pair_mode);

      // Line entries k >= 0 come from the main side, k < 0 are projected from the other side
      for (int k = 0; k <= 64; k++) s1_line[LineZero+k] <= main_refs[CrefCorner+k];
      for (int k = 1; k <= 32; k++) begin
        sample_t projected;
        projected = main_refs[CrefCorner];
        for (int m = 11; m <= 25; m++) begin
          if (mode == 6'(m)) projected = main_refs[CrefCorner-projection(k, m, 64)];
        end
        s1_line[LineZero-k] <= projected;
      end
      for (int k = 0; k <= 8; k++) s1_pair_line[PairLineZero+k] <= pair_refs[CrefCorner+k];
      for (int k = 1; k <= 4; k++) begin
        sample_t projected;
        projected = pair_refs[CrefCorner];
        for (int m = 11; m <= 25; m++) begin
          if (in_tag.pair_mode == 6'(m)) projected = pair_refs[CrefCorner-projection(k, m, 8)];
        end
        s1_pair_line[PairLineZero-k] <= projected;
      end

      // Positions and fractions per group of four lanes, which share a row.
      // Lane l of group g has x = 4 * b + l, so a horizontal mode gives
      // (x + 1) * angle as the group's (4 * b + 1) * angle plus l * angle, and
      // a vertical mode gives the same (y + 1) * angle to the whole group.
      for (int g = 0; g < RowGroups; g++) begin
        logic [9:0] sample_index;
        logic [4:0] y;
        logic [5:0] weight;
        logic signed [6:0] angle;
        logic signed [12:0] group_product;
        logic signed [12:0] triple;
        logic second;
        logic group_vertical;
        mode_t group_mode;
        second = in_tag.pair && g >= RowGroups / 2;
        group_mode = second ? in_tag.pair_mode : mode;
        group_vertical = group_mode >= 6'd18;
        sample_index = {in_tag.beat, 5'(4 * g)};
        y = 5'(sample_index >> in_tag.log2_size);
        if (second) y = y & 5'd3;
        angle = 7'(Angle[group_mode]);
        weight = group_vertical ? 6'(y) + 6'd1 : {1'b0, group_base(g, in_tag.log2_size), 2'b01};
        group_product = 13'(signed'({1'b0, weight}) * angle);
        triple = 13'(angle) + (13'(angle) <<< 1);
        s1_second[g] <= second;
        s1_y[g] <= y;
        s1_left[g] <= left_column[y];

        for (int l = 0; l < 4; l++) begin
          logic [4:0] x;
          logic [4:0] i;
          logic signed [12:0] product;
          logic signed [PosW-1:0] index;
          x = {group_base(g, in_tag.log2_size), 2'(l)};
          i = group_vertical ? x : y;
          product = group_product;
          if (!group_vertical) begin
            case (l)
              1: product = group_product + 13'(angle);
              2: product = group_product + (13'(angle) <<< 1);
              3: product = group_product + triple;
              default: product = group_product;
            endcase
          end
          index = PosW'(product >>> 5);
          s1_pos[4*g+l]  <= PosW'(index + PosW'(i) + PosW'(1) + PosW'(LineZero));
          s1_frac[4*g+l] <= product[4:0];
        end
      end

      // The top sample of a lane depends on the block size alone
      for (int c = 0; c < Lanes; c++) begin
        case (in_tag.log2_size)
          3'd2: s1_top[c] <= refs[CrefCorner+1+(c%4)];
          3'd3: s1_top[c] <= refs[CrefCorner+1+(c%8)];
          3'd4: s1_top[c] <= refs[CrefCorner+1+(c%16)];
          default: s1_top[c] <= refs[CrefCorner+1+c];
        endcase
      end
      s1_corner <= refs[CrefCorner];
      s1_left0  <= refs[CrefCorner-1];
      s1_top0   <= refs[CrefCorner+1];
      case (in_tag.log2_size)
        3'd2: begin
          s1_left_n <= refs[CrefCorner-1-4];
          s1_top_n  <= refs[CrefCorner+1+4];
        end
        3'd3: begin
          s1_left_n <= refs[CrefCorner-1-8];
          s1_top_n  <= refs[CrefCorner+1+8];
        end
        3'd4: begin
          s1_left_n <= refs[CrefCorner-1-16];
          s1_top_n  <= refs[CrefCorner+1+16];
        end
        default: begin
          s1_left_n <= refs[CrefCorner-1-32];
          s1_top_n  <= refs[CrefCorner+1+32];
        end
      endcase
      s1_dc <= dc;
    end
  end

  // Stage 2: line samples per lane, planar and edge values. The positions of
  // the eight lanes of a slot span at most eight line samples, and the lowest
  // is that of its first or last lane or, for two 4x4 rows, of the fourth or
  // fifth. Entries past the line read zero, where the fraction is always zero.
  localparam int unsigned SlotLanes = 8;
  localparam int unsigned Slots = Lanes / SlotLanes;
  localparam int unsigned WindowCount = SlotLanes + 1;
  localparam int unsigned ShiftLevels = $clog2(LineCount);
  localparam int unsigned PaddedCount = (1 << ShiftLevels) + WindowCount;

  typedef logic [LineCount-1:0][SampleW-1:0] line_t;
  typedef logic [WindowCount-1:0][SampleW-1:0] window_t;

  function automatic window_t cut_window(input line_t line, input logic [ShiftLevels-1:0] start);
    logic [PaddedCount-1:0][SampleW-1:0] padded;
    padded = '0;
    padded[LineCount-1:0] = line;
    for (int level = ShiftLevels - 1; level >= 0; level--) begin
      if (start[level]) padded = padded >> (SampleW << level);
    end
    return padded[WindowCount-1:0];
  endfunction

  function automatic logic [PosW-1:0] lower(input logic [PosW-1:0] a, input logic [PosW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  logic s2_valid;
  cand_tag_t s2_tag;
  sample_t [Lanes-1:0] s2_near;
  sample_t [Lanes-1:0] s2_far;
  logic [Lanes-1:0][4:0] s2_frac;
  sample_t [Lanes-1:0] s2_fixed;
  logic [Lanes-1:0] s2_use_fixed;

  function automatic sample_t edge_clip(input sample_t base, input sample_t value,
                                        input sample_t corner, input logic ten_bit);
    logic signed [EdgeW-1:0] diff;
    logic signed [EdgeW-1:0] sum;
    diff = EdgeW'(signed'({1'b0, value})) - EdgeW'(signed'({1'b0, corner}));
    sum  = EdgeW'(signed'({1'b0, base})) + (diff >>> 1);
    return clip_sample(20'(sum), ten_bit);
  endfunction

  // Line of the pair lanes
  line_t pair_line;

  always_comb begin
    pair_line = s1_line;
    if (s1_tag.pair) begin
      for (int k = 0; k < PairLineCount; k++) pair_line[PairLineBase+k] = s1_pair_line[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int s = 0; s < Slots; s++) begin
        logic [PosW-1:0] low_first;
        logic [PosW-1:0] low_last;
        logic [PosW-1:0] start;
        window_t window;
        low_first = lower(s1_pos[SlotLanes*s], s1_pos[SlotLanes*s+3]);
        low_last = lower(s1_pos[SlotLanes*s+4], s1_pos[SlotLanes*s+7]);
        start = lower(low_first, low_last);
        window = cut_window((s >= Slots / 2) ? pair_line : s1_line, ShiftLevels'(start));
        for (int l = 0; l < SlotLanes; l++) begin
          logic [2:0] offset;
          offset = 3'(s1_pos[SlotLanes*s+l] - start);
          s2_near[SlotLanes*s+l] <= window[offset];
          s2_far[SlotLanes*s+l]  <= window[4'(offset)+4'd1];
        end
      end
    end
  end

  // Planar row term (x + 1) * (top right - left), split like the positions
  // into 4 * b steps per group and one to four steps per lane
  logic [Lanes-1:0][SampleW+8:0] right_part;

  always_comb begin
    for (int g = 0; g < RowGroups; g++) begin
      logic signed [SampleW+1:0] step;
      logic signed [SampleW+8:0] wide;
      logic signed [SampleW+8:0] group_part;
      logic signed [SampleW+8:0] lane_part;
      logic [2:0] group_index;
      group_index = group_base(g, s1_tag.log2_size);
      step = signed'({2'b00, s1_top_n}) - signed'({2'b00, s1_left[g]});
      wide = (SampleW + 9)'(step);
      group_part = '0;
      if (group_index[0]) group_part = group_part + (wide <<< 2);
      if (group_index[1]) group_part = group_part + (wide <<< 3);
      if (group_index[2]) group_part = group_part + (wide <<< 4);
      for (int l = 0; l < 4; l++) begin
        case (l)
          0: lane_part = wide;
          1: lane_part = wide <<< 1;
          2: lane_part = wide + (wide <<< 1);
          default: lane_part = wide <<< 2;
        endcase
        right_part[4*g+l] = group_part + lane_part;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      logic [5:0] size;
      logic below_32;
      logic [EdgeW-1:0] three_dc;
      size = 6'(1 << s1_tag.log2_size);
      below_32 = s1_tag.log2_size != 3'd5;
      three_dc = EdgeW'(s1_dc) + EdgeW'({s1_dc, 1'b0});
      s2_tag <= s1_tag;
      for (int c = 0; c < Lanes; c++) begin
        logic signed [PlanarW+1:0] planar;
        logic signed [SampleW+1:0] below_step;
        logic signed [6:0] y_weight;
        logic signed [SampleW+8:0] below_part;
        logic x_zero;
        sample_t left;
        mode_t lane_mode;
        left = s1_left[c/4];
        x_zero = (5'(c) & 5'(size - 6'd1)) == '0;
        lane_mode = s1_second[c/4] ? s1_tag.pair_mode : s1_tag.mode;
        s2_frac[c] <= s1_frac[c];

        // N * (left + top) + (x + 1) * (top right - left) + (y + 1) * (bottom left - top)
        below_step = signed'({2'b00, s1_left_n}) - signed'({2'b00, s1_top[c]});
        y_weight = signed'({2'b00, s1_y[c/4]}) + 7'sd1;
        below_part = y_weight * below_step;
        planar = ((PlanarW + 2)'(left) + (PlanarW + 2)'(s1_top[c])) <<< s1_tag.log2_size;
        planar = planar + (PlanarW + 2)'(signed'(right_part[c])) + (PlanarW + 2)'(below_part) + (PlanarW + 2)'(size);

        s2_use_fixed[c] <= 1'b1;
        case (s1_kind[s1_second[c/4]])
          KindPlanar: s2_fixed[c] <= sample_t'(planar >>> (s1_tag.log2_size + 3'd1));
          KindDc: begin
            if (below_32 && x_zero && s1_y[c/4] == '0) begin
              s2_fixed[c] <= sample_t'((EdgeW'(s1_left0) + EdgeW'({s1_dc, 1'b0}) + EdgeW'(s1_top0)
                                        + EdgeW'(2)) >> 2);
            end else if (below_32 && s1_y[c/4] == '0) begin
              s2_fixed[c] <= sample_t'((EdgeW'(s1_top[c]) + three_dc + EdgeW'(2)) >> 2);
            end else if (below_32 && x_zero) begin
              s2_fixed[c] <= sample_t'((EdgeW'(left) + three_dc + EdgeW'(2)) >> 2);
            end else s2_fixed[c] <= s1_dc;
          end
          default: begin
            if (below_32 && lane_mode == ModeVer && x_zero) begin
              s2_fixed[c] <= edge_clip(s1_top0, left, s1_corner, bit_depth_10);
            end else if (below_32 && lane_mode == ModeHor && s1_y[c/4] == '0) begin
              s2_fixed[c] <= edge_clip(s1_left0, s1_top[c], s1_corner, bit_depth_10);
            end else begin
              s2_use_fixed[c] <= 1'b0;
              s2_fixed[c] <= '0;
            end
          end
        endcase
      end
    end
  end

  // Original beat, read beside stage 2
  assign orig_rd_en   = s1_valid;
  assign orig_rd_addr = {s1_tag.third, s1_tag.beat | BeatW'(s1_tag.sub[1])};

  // Stage 3: interpolation as 32 * near + frac * (far - near), and residual
  always_ff @(posedge clk) begin
    if (!rst_n) res_valid <= 1'b0;
    else res_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      res_tag <= s2_tag;
      for (int c = 0; c < Lanes; c++) begin
        sample_t pred;
        logic signed [SampleW:0] step;
        logic signed [SampleW+5:0] ramp;
        logic signed [SampleW+6:0] blend;
        step  = signed'({1'b0, s2_far[c]}) - signed'({1'b0, s2_near[c]});
        ramp  = signed'({1'b0, s2_frac[c]}) * step;
        blend = signed'({1'b0, s2_near[c], 5'd16}) + ramp;
        pred  = s2_use_fixed[c] ? s2_fixed[c] : sample_t'(blend >>> 5);
        if (s2_tag.log2_size == 3'd2 && c >= 16 && !s2_tag.pair) res[c] <= '0;
        else if (s2_tag.log2_size == 3'd2)
          res[c] <= $signed({1'b0, orig_rd_data[{s2_tag.sub[0], 4'(c)}]}) - $signed({1'b0, pred});
        else res[c] <= $signed({1'b0, orig_rd_data[c]}) - $signed({1'b0, pred});
      end
    end
  end

endmodule
