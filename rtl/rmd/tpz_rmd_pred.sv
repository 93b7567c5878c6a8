// Rough-search reference preparation and predictor, one block row per beat
//
// A prepare request substitutes the gathered references, applies the
// smoothing filter the mode asks for and derives the DC value and the
// filtered DC edges. Row beats then carry up to 32 original samples of one
// block row, and the unit returns the residual of that row against the
// prediction, zero past the block width.
module tpz_rmd_pred
  import tpz_pkg::*;
#(
    localparam int unsigned ResidW = SampleW + 1,
    localparam int unsigned RowW   = SrcWordSamples
) (
    input logic clk,
    input logic rst_n,

    input  logic                             prep_start,
    input  logic  [MaxRefs-1:0][SampleW-1:0] prep_refs,
    input  logic  [MaxRefs-1:0]              prep_avail,
    input  logic  [        2:0]              prep_log2_size,
    input  mode_t                            prep_mode,
    input  logic                             prep_bit_depth_10,
    output logic                             prep_busy,
    output logic                             prep_done,

    input  logic                                row_valid,
    input  logic        [     4:0]              row_index,
    input  logic        [     4:0]              row_offset,
    input  logic                                row_last,
    input  logic        [RowW-1:0][SampleW-1:0] row_samples,
    output logic                                res_valid,
    output logic        [     4:0]              res_index,
    output logic                                res_last,
    output logic signed [RowW-1:0][ ResidW-1:0] res_row
);

  localparam int unsigned PrepStages = 6;
  localparam int unsigned SumW = 16;
  localparam int unsigned SideMax = 64;

  // Prepare sequencing
  logic [PrepStages-1:0] prep_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) prep_pipe <= '0;
    else prep_pipe <= {prep_pipe[PrepStages-2:0], prep_start};
  end

  assign prep_busy = |prep_pipe;
  assign prep_done = prep_pipe[PrepStages-1];

  // Stage 1: request
  logic [MaxRefs-1:0][SampleW-1:0] raw_refs;
  logic [MaxRefs-1:0] raw_avail;
  logic [2:0] log2_size;
  mode_t mode;
  logic bit_depth_10;

  always_ff @(posedge clk) begin
    if (prep_start) begin
      raw_refs <= prep_refs;
      raw_avail <= prep_avail;
      log2_size <= prep_log2_size;
      mode <= prep_mode;
      bit_depth_10 <= prep_bit_depth_10;
    end
  end

  // Stage 2: substitution
  logic [MaxRefs-1:0][SampleW-1:0] subst_comb;
  logic [MaxRefs-1:0][SampleW-1:0] subst_refs;

  tpz_ref_subst u_subst (
      .refs_in     (raw_refs),
      .avail_in    (raw_avail),
      .log2_size   (log2_size),
      .bit_depth_10(bit_depth_10),
      .refs_out    (subst_comb)
  );

  always_ff @(posedge clk) begin
    if (prep_pipe[0]) subst_refs <= subst_comb;
  end

  function automatic sample_t smooth(input sample_t lower, input sample_t middle,
                                     input sample_t upper);
    logic [SampleW+1:0] sum;
    sum = (SampleW + 2)'(lower) + (SampleW + 2)'({middle, 1'b0}) + (SampleW + 2)'(upper) + (SampleW + 2)'(2);
    return sample_t'(sum >> 2);
  endfunction

  // Stage 3: [1 2 1] smoothing where the mode and size call for it
  logic filter_on;
  logic [ModeW-1:0] dist_ver;
  logic [ModeW-1:0] dist_hor;
  logic [ModeW-1:0] min_dist;
  logic [MaxRefs-1:0][SampleW-1:0] refs;

  always_comb begin
    dist_ver = (mode > ModeVer) ? mode - ModeVer : ModeVer - mode;
    dist_hor = (mode > ModeHor) ? mode - ModeHor : ModeHor - mode;
    min_dist = (dist_ver < dist_hor) ? dist_ver : dist_hor;
    case (log2_size)
      3'd3: filter_on = min_dist > 6'd7;
      3'd4: filter_on = min_dist > 6'd1;
      3'd5: filter_on = min_dist > 6'd0;
      default: filter_on = 1'b0;
    endcase
    if (mode == ModeDc) filter_on = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (prep_pipe[1]) begin
      for (int i = 0; i < MaxRefs; i++) begin
        if (filter_on && i > 0 && i < (4 << log2_size)) begin
          refs[i] <= smooth(subst_refs[i-1], subst_refs[i], subst_refs[i+1]);
        end else begin
          refs[i] <= subst_refs[i];
        end
      end
    end
  end

  // Natural order: above(c) = p(c, -1), left(r) = p(-1, r)
  sample_t [SideMax-1:0] above;
  sample_t [SideMax-1:0] left;

  always_comb begin
    above = '0;
    left  = '0;
    for (int size = 2; size <= 5; size++) begin
      if (log2_size == 3'(size)) begin
        for (int k = 0; k < (2 << size); k++) begin
          left[k]  = refs[(2<<size)-1-k];
          above[k] = refs[(2<<size)+1+k];
        end
      end
    end
  end

  // Stage 4: DC partial sums of four
  logic [15:0][SumW-1:0] dc_partial;

  always_ff @(posedge clk) begin
    if (prep_pipe[2]) begin
      for (int g = 0; g < 8; g++) begin
        sample_t [3:0] top_part;
        sample_t [3:0] left_part;
        for (int k = 0; k < 4; k++) begin
          top_part[k]  = ((g * 4 + k) < (1 << log2_size)) ? above[g*4+k] : '0;
          left_part[k] = ((g * 4 + k) < (1 << log2_size)) ? left[g*4+k] : '0;
        end
        dc_partial[g] <= (SumW'(top_part[0]) + SumW'(top_part[1]))
            + (SumW'(top_part[2]) + SumW'(top_part[3]));
        dc_partial[g+8] <= (SumW'(left_part[0]) + SumW'(left_part[1]))
            + (SumW'(left_part[2]) + SumW'(left_part[3]));
      end
    end
  end

  // Stage 5: DC value
  sample_t dc_total;
  sample_t dc_value;

  always_comb begin
    logic [7:0][SumW-1:0] level1;
    logic [3:0][SumW-1:0] level2;
    logic [1:0][SumW-1:0] level3;
    for (int i = 0; i < 8; i++) level1[i] = dc_partial[2*i] + dc_partial[2*i+1];
    for (int i = 0; i < 4; i++) level2[i] = level1[2*i] + level1[2*i+1];
    for (int i = 0; i < 2; i++) level3[i] = level2[2*i] + level2[2*i+1];
    dc_total = sample_t'((level3[0] + level3[1] + SumW'(1 << log2_size)) >> (log2_size + 3'd1));
  end

  always_ff @(posedge clk) begin
    if (prep_pipe[3]) dc_value <= dc_total;
  end

  // Stage 6: filtered DC edges, only below 32x32
  localparam int unsigned EdgeW = SampleW + 2;

  sample_t dc_corner;
  sample_t [RowW-1:0] dc_top;
  sample_t [RowW-1:0] dc_left;
  logic edge_filter;
  logic [EdgeW-1:0] three_dc;

  assign three_dc = EdgeW'(dc_value) + EdgeW'({dc_value, 1'b0});

  always_ff @(posedge clk) begin
    if (prep_pipe[4]) begin
      dc_corner <= sample_t'((EdgeW'(left[0]) + EdgeW'({dc_value, 1'b0}) + EdgeW'(above[0])
                              + EdgeW'(2)) >> 2);
      for (int c = 0; c < RowW; c++) begin
        dc_top[c]  <= sample_t'((EdgeW'(above[c]) + three_dc + EdgeW'(2)) >> 2);
        dc_left[c] <= sample_t'((EdgeW'(left[c]) + three_dc + EdgeW'(2)) >> 2);
      end
      edge_filter <= log2_size < 3'd5;
    end
  end

  // Row beat: original minus prediction
  sample_t [RowW-1:0] orig;
  sample_t [RowW-1:0] pred;

  always_comb begin
    for (int c = 0; c < RowW; c++) begin
      orig[c] = row_samples[5'(row_offset+5'(c))];
      if (!edge_filter) pred[c] = dc_value;
      else if (row_index == '0 && c == 0) pred[c] = dc_corner;
      else if (row_index == '0) pred[c] = dc_top[c];
      else if (c == 0) pred[c] = dc_left[row_index];
      else pred[c] = dc_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) res_valid <= 1'b0;
    else res_valid <= row_valid;
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      res_index <= row_index;
      res_last  <= row_last;
      for (int c = 0; c < RowW; c++) begin
        if (c < (1 << log2_size)) res_row[c] <= $signed({1'b0, orig[c]}) - $signed({1'b0, pred[c]});
        else res_row[c] <= '0;
      end
    end
  end

endmodule
