// Reference preparation of the rough search
//
// The gather loads one block's raw references, centred on the corner, with
// their availability. We substitute the unavailable ones, then make the
// smoothed copy and the DC value, and hold the context until the scoring side
// takes it. Entries outside the block's 4N + 1 references read zero.
module tpz_rmd_prep
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic bit_depth_10,
    input logic strong_smooth,

    output logic                  idle,
    input  logic                  load,
    input  block_t                load_block,
    input  logic   [         1:0] load_third,
    input  cref_t                 load_refs,
    input  logic   [RefUnits-1:0] load_avail,

    output logic ctx_valid,
    input  logic ctx_take,
    output ctx_t ctx
);

  localparam int unsigned PartW = SampleW + 3;
  localparam int unsigned DcSumW = SampleW + 7;
  localparam int unsigned FlatW = SampleW + 3;
  localparam int unsigned RampW = SampleW + 8;

  typedef enum logic [2:0] {
    PIdle,
    PSubst,
    PFilter,
    PDc,
    PReady
  } prep_state_e;

  prep_state_e prep;
  block_t blk;
  logic [1:0] third;
  logic [6:0] side;

  assign side = 7'(1 << blk.log2_size);

  // Raw references of the loaded block
  cref_t refs_held;
  logic [RefUnits-1:0] avail_held;
  cref_t refs_subst;

  always_ff @(posedge clk) begin
    if (load) begin
      refs_held  <= load_refs;
      avail_held <= load_avail;
      blk        <= load_block;
      third      <= load_third;
    end
  end

  // Substitution in units of four samples. Centred order is the scan order,
  // availability comes in units (16 left, the corner, 16 above), and entries
  // past the block are never available, so we scan the units instead of the
  // samples. An unavailable unit takes the last sample of the nearest
  // available unit before it, or the first sample of the first available one.
  localparam int unsigned ScanUnits = RefUnits;
  localparam int unsigned ScanLevels = $clog2(ScanUnits);

  function automatic int unit_first(input int unit);
    if (unit < 16) return 4 * unit;
    if (unit == 16) return CrefCorner;
    return CrefCorner + 1 + 4 * (unit - 17);
  endfunction

  function automatic int unit_last(input int unit);
    if (unit == 16) return CrefCorner;
    return unit_first(unit) + 3;
  endfunction

  function automatic int unit_of(input int index);
    if (index < CrefCorner) return index / 4;
    if (index == CrefCorner) return 16;
    return 17 + (index - CrefCorner - 1) / 4;
  endfunction

  always_comb begin
    logic [ScanUnits-1:0] unit_ok;
    logic [ScanUnits-1:0] scan_ok;
    sample_t [ScanUnits-1:0] scan_value;
    logic first_found;
    sample_t first_value;
    sample_t fallback;

    for (int unit = 0; unit < ScanUnits; unit++) begin
      unit_ok[unit] = avail_held[unit];
      scan_ok[unit] = unit_ok[unit];
      scan_value[unit] = refs_held[unit_last(unit)];
    end

    // Nearest available unit at or before each unit
    for (int level = 0; level < ScanLevels; level++) begin
      for (int unit = ScanUnits - 1; unit >= (1 << level); unit--) begin
        if (!scan_ok[unit]) begin
          scan_ok[unit] = scan_ok[unit-(1<<level)];
          scan_value[unit] = scan_value[unit-(1<<level)];
        end
      end
    end

    first_found = 1'b0;
    first_value = '0;
    for (int unit = ScanUnits - 1; unit >= 0; unit--) begin
      if (unit_ok[unit]) begin
        first_found = 1'b1;
        first_value = refs_held[unit_first(unit)];
      end
    end
    fallback = first_found ? first_value : (bit_depth_10 ? sample_t'(512) : sample_t'(128));

    for (int i = 0; i < CrefCount; i++) begin
      int unit;
      unit = unit_of(i);
      if (unit_ok[unit]) refs_subst[i] = refs_held[i];
      else if (unit > 0 && scan_ok[unit-1]) refs_subst[i] = scan_value[unit-1];
      else refs_subst[i] = fallback;
    end
  end

  cref_t plain;

  always_ff @(posedge clk) begin
    if (prep == PSubst) begin
      for (int i = 0; i < CrefCount; i++) begin
        if (i >= CrefCorner - (2 * int'(side)) && i <= CrefCorner + (2 * int'(side))) begin
          plain[i] <= refs_subst[i];
        end else plain[i] <= '0;
      end
    end
  end

  // Smoothed copy: strong bilinear for 32x32 when both sides are flat, else
  // [1 2 1]. The bilinear ramp is 64 * corner + m * (end - corner) for
  // m = 1 .. 63, so we build the eight low and eight high multiples of each
  // side once, and every entry adds one of each.
  cref_t smooth_next;
  logic  strong_use;
  typedef logic signed [RampW-1:0] ramp_t;

  ramp_t ramp_low [2][8];
  ramp_t ramp_high[2][8];

  always_comb begin
    logic signed [FlatW-1:0] flat_top;
    logic signed [FlatW-1:0] flat_left;
    logic signed [FlatW-1:0] limit;
    ramp_t step[2];
    ramp_t base;
    limit = bit_depth_10 ? FlatW'(32) : FlatW'(8);
    flat_top = FlatW'(plain[CrefCorner]) + FlatW'(plain[CrefCorner+64])
        - FlatW'({plain[CrefCorner+32], 1'b0});
    flat_left = FlatW'(plain[CrefCorner]) + FlatW'(plain[CrefCorner-64])
        - FlatW'({plain[CrefCorner-32], 1'b0});
    if (flat_top < 0) flat_top = -flat_top;
    if (flat_left < 0) flat_left = -flat_left;
    strong_use  = strong_smooth && blk.log2_size == 3'd5 && flat_top < limit && flat_left < limit;

    smooth_next = plain;
    for (int i = 1; i < CrefCount - 1; i++) begin
      if (i > CrefCorner - (2 * int'(side)) && i < CrefCorner + (2 * int'(side))) begin
        smooth_next[i] = sample_t'((12'(plain[i-1]) + 12'({plain[i], 1'b0}) + 12'(plain[i+1])
                                    + 12'd2) >> 2);
      end
    end

    // Side 0 runs down the left column, side 1 along the above row
    step[0] = RampW'(plain[0]) - RampW'(plain[CrefCorner]);
    step[1] = RampW'(plain[CrefCount-1]) - RampW'(plain[CrefCorner]);
    base = RampW'({plain[CrefCorner], 6'd32});
    for (int side_index = 0; side_index < 2; side_index++) begin
      for (int j = 0; j < 8; j++) begin
        ramp_low[side_index][j]  = step[side_index] * RampW'(j);
        ramp_high[side_index][j] = base + (ramp_low[side_index][j] <<< 3);
      end
    end
    if (strong_use) begin
      for (int m = 1; m < 64; m++) begin
        smooth_next[CrefCorner-m] = sample_t'((ramp_high[0][m/8] + ramp_low[0][m%8]) >>> 6);
        smooth_next[CrefCorner+m] = sample_t'((ramp_high[1][m/8] + ramp_low[1][m%8]) >>> 6);
      end
    end
  end

  // DC value from the plain references, partial sums of eight first
  cref_t smooth;
  logic [7:0][PartW-1:0] dc_part;
  sample_t dc_value;

  always_ff @(posedge clk) begin
    if (prep == PFilter) begin
      smooth <= smooth_next;
      for (int g = 0; g < 4; g++) begin
        logic [PartW-1:0] top_sum;
        logic [PartW-1:0] left_sum;
        top_sum  = '0;
        left_sum = '0;
        for (int k = 0; k < 8; k++) begin
          if (g * 8 + k < int'(side)) begin
            top_sum  = top_sum + PartW'(plain[CrefCorner+1+g*8+k]);
            left_sum = left_sum + PartW'(plain[CrefCorner-1-g*8-k]);
          end
        end
        dc_part[g]   <= top_sum;
        dc_part[g+4] <= left_sum;
      end
    end
  end

  // A 4x4 block sums its eight references at once and skips the DC stage
  always_ff @(posedge clk) begin
    if (prep == PFilter && blk.log2_size == 3'd2) begin
      logic [PartW-1:0] total;
      total = PartW'(4);
      for (int k = 1; k <= 4; k++) begin
        total = total + PartW'(plain[CrefCorner+k]) + PartW'(plain[CrefCorner-k]);
      end
      dc_value <= sample_t'(total >> 3);
    end else if (prep == PDc) begin
      logic [DcSumW-1:0] total;
      total = DcSumW'(side);
      for (int g = 0; g < 8; g++) total = total + DcSumW'(dc_part[g]);
      dc_value <= sample_t'(total >> (blk.log2_size + 3'd1));
    end
  end

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) prep <= PIdle;
    else if (start) prep <= PIdle;
    else begin
      case (prep)
        PIdle:   if (load) prep <= load_block.finish ? PReady : PSubst;
        PSubst:  prep <= PFilter;
        PFilter: prep <= (blk.log2_size == 3'd2) ? PReady : PDc;
        PDc:     prep <= PReady;
        PReady:  if (ctx_take) prep <= PIdle;
        default: prep <= PIdle;
      endcase
    end
  end

  assign idle = prep == PIdle;
  assign ctx_valid = prep == PReady;
  assign ctx.block = blk;
  assign ctx.third = third;
  assign ctx.plain = plain;
  assign ctx.smooth = smooth;
  assign ctx.dc = dc_value;

endmodule
