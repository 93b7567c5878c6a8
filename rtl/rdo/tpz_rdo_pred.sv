// Intra prediction of block-path jobs, a beat per cycle, with the original samples
// of the same beat. In the cycle a job is taken we smooth its references, and the
// next cycle loads a generator with the angular reference of the mode and the DC
// value. A chain job has its own generator and always issues, while background
// jobs wait in a second generator and a spare register until the lane lets them.
module tpz_rdo_pred
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    accept,
    input  logic                                    chain_in,
    input  logic       [  MaxRefs-1:0][SampleW-1:0] refs_in,
    input  mode_t                                   mode_in,
    input  logic       [          2:0]              log2_size_in,
    input  comp_e                                   comp_in,
    input  logic       [          3:0]              x4_in,
    input  logic       [          3:0]              y4_in,
    input  ctx_t                                    ctx_in,
    input  logic                                    region_in,
    input  logic                                    bit_depth_10_in,
    input  logic                                    strong_smooth_in,
    input  logic                                    chain_go,
    input  logic                                    bg_hold,
    input  logic                                    bg_start_ok,
    input  logic                                    bg_short_ok,
    output logic                                    bg_room,
    output logic       [          2:0]              bg_log2_size,
    output logic                                    bg_start,
    output logic                                    short_issue,
    output cache_req_t                              cache_req,
    input  sample_t    [BeatElems-1:0]              cache_data,
    output beat_t                                   beat_out,
    output sample_t    [BeatElems-1:0]              pred_out,
    output sample_t    [BeatElems-1:0]              orig_out
);

  localparam int unsigned SetupStages = 1;
  localparam int unsigned LineLen = 64;
  localparam int unsigned ExtLow = 32;
  localparam int unsigned ExtLen = 98;
  localparam int unsigned ExtIdxW = 7;

  typedef struct packed {
    logic valid;
    logic chain;
    ctx_t ctx;
    logic region;
    logic bit_depth_10;
    logic strong_smooth;
    logic [2:0] log2_size;
    comp_e comp;
    mode_t mode;
    logic [3:0] x4;
    logic [3:0] y4;
  } setup_t;

  setup_t setup_in;
  setup_t setup_q  [SetupStages];

  // Job fields, smoothed in the cycle the job is taken
  always_comb begin
    setup_in.valid = accept;
    setup_in.chain = chain_in;
    setup_in.ctx = ctx_in;
    setup_in.region = region_in;
    setup_in.bit_depth_10 = bit_depth_10_in;
    setup_in.strong_smooth = strong_smooth_in;
    setup_in.log2_size = log2_size_in;
    setup_in.comp = comp_in;
    setup_in.mode = mode_in;
    setup_in.x4 = x4_in;
    setup_in.y4 = y4_in;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) setup_q[0].valid <= 1'b0;
    else setup_q[0].valid <= setup_in.valid;
    setup_q[0].chain <= setup_in.chain;
    setup_q[0].ctx <= setup_in.ctx;
    setup_q[0].region <= setup_in.region;
    setup_q[0].bit_depth_10 <= setup_in.bit_depth_10;
    setup_q[0].strong_smooth <= setup_in.strong_smooth;
    setup_q[0].log2_size <= setup_in.log2_size;
    setup_q[0].comp <= setup_in.comp;
    setup_q[0].mode <= setup_in.mode;
    setup_q[0].x4 <= setup_in.x4;
    setup_q[0].y4 <= setup_in.y4;
  end

  // Reference smoothing
  logic smooth;
  logic strong_smooth;
  logic [7:0] last_ref;
  logic [MaxRefs-1:0][SampleW-1:0] refs_smooth;

  always_comb begin
    logic [ModeW-1:0] to_vertical;
    logic [ModeW-1:0] to_horizontal;
    logic [ModeW-1:0] distance;
    logic [ModeW-1:0] threshold;
    logic signed [SampleW+2:0] bend_above;
    logic signed [SampleW+2:0] bend_left;
    logic signed [SampleW+2:0] limit;
    to_vertical = (setup_in.mode > ModeVer) ? setup_in.mode - ModeVer : ModeVer - setup_in.mode;
    to_horizontal = (setup_in.mode > ModeHor) ? setup_in.mode - ModeHor : ModeHor - setup_in.mode;
    distance = (to_vertical < to_horizontal) ? to_vertical : to_horizontal;
    case (setup_in.log2_size)
      3'd3: threshold = 6'd7;
      3'd4: threshold = 6'd1;
      default: threshold = 6'd0;
    endcase
    smooth = (setup_in.comp == CompY) && (setup_in.mode != ModeDc)
        && (setup_in.log2_size != 3'd2) && (distance > threshold);
    last_ref = 8'(4 << setup_in.log2_size);

    // Strong smoothing only at 32x32: corner 64, far ends 0 and 128, middles 32 and 96
    bend_above = (SampleW+3)'(refs_in[64]) + (SampleW+3)'(refs_in[128])
        - (SampleW+3)'({refs_in[96], 1'b0});
    bend_left = (SampleW+3)'(refs_in[64]) + (SampleW+3)'(refs_in[0])
        - (SampleW+3)'({refs_in[32], 1'b0});
    if (bend_above < 0) bend_above = -bend_above;
    if (bend_left < 0) bend_left = -bend_left;
    limit = setup_in.bit_depth_10 ? (SampleW + 3)'(32) : (SampleW + 3)'(8);
    strong_smooth = smooth && setup_in.strong_smooth && setup_in.log2_size == 3'd5
        && bend_above < limit && bend_left < limit;
  end

  // Strong smoothing as a ramp from one end, (i * a + (64 - i) * b) = 64 * b + i * (a - b),
  // which takes one product per sample instead of two
  localparam int unsigned RampW = SampleW + 8;

  logic signed [RampW-1:0] ramp_low;
  logic signed [RampW-1:0] ramp_high;

  assign ramp_low  = RampW'(refs_in[64]) - RampW'(refs_in[0]);
  assign ramp_high = RampW'(refs_in[128]) - RampW'(refs_in[64]);

  always_comb begin
    logic signed [RampW-1:0] ramp;
    ramp = '0;
    refs_smooth[0] = refs_in[0];
    refs_smooth[MaxRefs-1] = refs_in[MaxRefs-1];
    for (int i = 1; i < MaxRefs - 1; i++) begin
      if (strong_smooth && i == 64) begin
        refs_smooth[i] = refs_in[i];
      end else if (strong_smooth && i < 64) begin
        ramp = (RampW'(i) * ramp_low + RampW'(32)) >>> 6;
        refs_smooth[i] = SampleW'(RampW'(refs_in[0]) + ramp);
      end else if (strong_smooth && i > 64) begin
        ramp = (RampW'(i - 64) * ramp_high + RampW'(32)) >>> 6;
        refs_smooth[i] = SampleW'(RampW'(refs_in[64]) + ramp);
      end else if (smooth && 8'(i) < last_ref) begin
        refs_smooth[i] = SampleW'((12'(refs_in[i-1]) + {1'b0, refs_in[i], 1'b0}
                                      + 12'(refs_in[i+1]) + 12'd2) >> 2);
      end else begin
        refs_smooth[i] = refs_in[i];
      end
    end
  end

  // Left and above lines, left(y) = refs[2N-1-y] and above(x) = refs[2N+1+x]
  sample_t [LineLen-1:0] left_q;
  sample_t [LineLen-1:0] above_q;
  sample_t corner_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LineLen; i++) begin
      left_q[i]  <= '0;
      above_q[i] <= '0;
      case (setup_in.log2_size)
        3'd2: begin
          if (i < 8) begin
            left_q[i]  <= refs_smooth[7-i];
            above_q[i] <= refs_smooth[9+i];
          end
        end
        3'd3: begin
          if (i < 16) begin
            left_q[i]  <= refs_smooth[15-i];
            above_q[i] <= refs_smooth[17+i];
          end
        end
        3'd4: begin
          if (i < 32) begin
            left_q[i]  <= refs_smooth[31-i];
            above_q[i] <= refs_smooth[33+i];
          end
        end
        default: begin
          left_q[i]  <= refs_smooth[63-i];
          above_q[i] <= refs_smooth[65+i];
        end
      endcase
    end
    case (setup_in.log2_size)
      3'd2: corner_q <= refs_smooth[8];
      3'd3: corner_q <= refs_smooth[16];
      3'd4: corner_q <= refs_smooth[32];
      default: corner_q <= refs_smooth[64];
    endcase
  end

  // DC sum, from the references as given because DC is never smoothed. We add
  // eight partial sums of eight samples here and their total in the next cycle,
  // because one 64-sample add does not fit a cycle.
  localparam int unsigned DcW = SampleW + 7;
  localparam int unsigned DcPartW = SampleW + 3;
  localparam int unsigned DcParts = 8;
  localparam int unsigned DcHalf = 32;

  sample_t [2*DcHalf-1:0] dc_terms;
  logic [DcParts-1:0][DcPartW-1:0] dc_part_q;

  always_comb begin
    for (int i = 0; i < DcHalf; i++) begin
      dc_terms[2*i]   = '0;
      dc_terms[2*i+1] = '0;
      case (setup_in.log2_size)
        3'd2: begin
          if (i < 4) begin
            dc_terms[2*i]   = refs_in[7-i];
            dc_terms[2*i+1] = refs_in[9+i];
          end
        end
        3'd3: begin
          if (i < 8) begin
            dc_terms[2*i]   = refs_in[15-i];
            dc_terms[2*i+1] = refs_in[17+i];
          end
        end
        3'd4: begin
          if (i < 16) begin
            dc_terms[2*i]   = refs_in[31-i];
            dc_terms[2*i+1] = refs_in[33+i];
          end
        end
        default: begin
          dc_terms[2*i]   = refs_in[63-i];
          dc_terms[2*i+1] = refs_in[65+i];
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < DcParts; part++) begin
      logic [3:0][DcPartW-1:0] pair;
      for (int j = 0; j < 4; j++) begin
        pair[j] = DcPartW'(dc_terms[8*part+2*j]) + DcPartW'(dc_terms[8*part+2*j+1]);
      end
      dc_part_q[part] <= (pair[0] + pair[1]) + (pair[2] + pair[3]);
    end
  end

  // Total of the partial sums with the rounding term
  logic [DcW-1:0] dc_sum;

  always_comb begin
    logic [3:0][DcW-1:0] pair;
    for (int j = 0; j < 4; j++) begin
      pair[j] = DcW'(dc_part_q[2*j]) + DcW'(dc_part_q[2*j+1]);
    end
    dc_sum = (pair[0] + pair[1]) + (pair[2] + pair[3]) + (DcW'(1) << setup_q[0].log2_size);
  end

  // Angular reference of the mode, ext[i + ExtLow] = ref[i] for i = -32 .. 65
  logic vertical;
  sample_t [ExtLen-1:0] ext;
  sample_t [ExtLow-1:0] ext_projected;
  sample_t dc;

  assign vertical = setup_q[0].mode >= 6'd18;
  assign dc = SampleW'(dc_sum >> (setup_q[0].log2_size + 3'd1));

  always_comb begin
    ext[ExtLow-1:0] = ext_projected;
    ext[ExtLow] = corner_q;
    for (int i = 1; i < int'(ExtLen) - int'(ExtLow); i++) begin
      ext[i+ExtLow] = (i <= 64) ? (vertical ? above_q[i-1] : left_q[i-1]) : '0;
    end
  end

  // Below zero the reference is projected from the other line by invAngle.
  // There are eight invAngle values, so each position picks one of eight fixed
  // samples rather than computing an index into the line.
  function automatic int projected_side(input int i, input int inverse);
    int side;
    side = (i * inverse + 128) >>> 8;
    if (side > 64) side = 64;
    if (side == 0) side = 1;
    return side;
  endfunction

  logic [2:0] inverse_class;

  always_comb begin
    if (setup_q[0].mode >= 6'd11 && setup_q[0].mode <= 6'd17) begin
      inverse_class = 3'(setup_q[0].mode - 6'd11);
    end else if (setup_q[0].mode >= 6'd19 && setup_q[0].mode <= 6'd25) begin
      inverse_class = 3'(6'd25 - setup_q[0].mode);
    end else begin
      inverse_class = 3'd7;
    end
  end

  for (genvar i = 1; i <= ExtLow; i++) begin : g_projected
    sample_t [7:0] from_left;
    sample_t [7:0] from_above;
    for (genvar c = 0; c < 8; c++) begin : g_class
      localparam int Side = projected_side(-i, int'(inv_angle(6'(11 + c))));
      assign from_left[c]  = left_q[Side-1];
      assign from_above[c] = above_q[Side-1];
    end
    assign ext_projected[ExtLow-i] =
        vertical ? from_left[inverse_class] : from_above[inverse_class];
  end

  // Generators
  typedef enum logic [1:0] {
    KindPlanar,
    KindDc,
    KindAngular
  } kind_e;

  typedef struct packed {
    logic [BeatIdxW-1:0] last_beat;
    ctx_t ctx;
    logic region;
    logic bit_depth_10;
    logic dst;
    logic [2:0] log2_size;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    kind_e kind;
    logic vertical;
    logic signed [6:0] angle;
    logic dc_filter;
    logic hor_filter;
    logic ver_filter;
    sample_t dc;
    sample_t corner;
    sample_t [ExtLen-1:0] ext;
    sample_t [32:0] left;
    sample_t [32:0] above;
  } gen_t;

  gen_t loaded;

  always_comb begin
    logic luma_edge;
    luma_edge = setup_q[0].comp == CompY && setup_q[0].log2_size != 3'd5;
    loaded.last_beat = BeatIdxW'(block_beats(setup_q[0].log2_size) - 7'd1);
    loaded.ctx = setup_q[0].ctx;
    loaded.region = setup_q[0].region;
    loaded.bit_depth_10 = setup_q[0].bit_depth_10;
    loaded.dst = setup_q[0].comp == CompY && setup_q[0].log2_size == 3'd2;
    loaded.log2_size = setup_q[0].log2_size;
    loaded.comp = setup_q[0].comp;
    loaded.x4 = setup_q[0].x4;
    loaded.y4 = setup_q[0].y4;
    if (setup_q[0].mode == ModePlanar) loaded.kind = KindPlanar;
    else if (setup_q[0].mode == ModeDc) loaded.kind = KindDc;
    else loaded.kind = KindAngular;
    loaded.vertical = setup_q[0].mode >= 6'd18;
    loaded.angle = pred_angle(setup_q[0].mode);
    loaded.dc_filter = luma_edge && setup_q[0].mode == ModeDc;
    loaded.hor_filter = luma_edge && setup_q[0].mode == ModeHor;
    loaded.ver_filter = luma_edge && setup_q[0].mode == ModeVer;
    loaded.dc = dc;
    loaded.corner = corner_q;
    loaded.ext = ext;
    loaded.left = left_q[32:0];
    loaded.above = above_q[32:0];
  end

  // The chain generator issues every cycle once loaded. The background one
  // issues when the lane allows it, and a spare register takes the next
  // background job meanwhile, so background blocks can follow without a gap.
  gen_t chain_gen;
  gen_t bg_gen;
  gen_t spare_gen;
  logic chain_busy;
  logic bg_busy;
  logic spare_valid;
  logic [BeatIdxW-1:0] chain_beat;
  logic [BeatIdxW-1:0] bg_beat;
  logic chain_issue;
  logic bg_issue;
  logic bg_last;
  logic bg_free;
  logic setup_bg;
  logic chain_soon;
  logic wide_q;

  assign chain_issue = chain_busy;
  assign setup_bg = setup_q[0].valid && !setup_q[0].chain;
  assign bg_log2_size = bg_gen.log2_size;
  assign bg_last = bg_beat == bg_gen.last_beat;

  // A background pair of 32x32 beats must not straddle the start of a chain
  // block, and a narrow beat never follows a wide one, because the row pass
  // hands out wide beats a cycle later.
  assign chain_soon = (chain_busy && chain_beat != chain_gen.last_beat)
      || (setup_q[0].valid && setup_q[0].chain) || chain_go;

  always_comb begin
    bg_issue = 1'b0;
    if (bg_busy && !chain_issue && (bg_beat != '0 || bg_start_ok)) begin
      case (bg_gen.log2_size)
        3'd2: bg_issue = !wide_q && bg_short_ok;
        3'd5: bg_issue = bg_beat[0] || (!chain_soon && !bg_hold);
        default: bg_issue = !wide_q && !bg_hold;
      endcase
    end
  end

  assign bg_start = bg_issue && bg_beat == '0;
  // Kept apart from bg_issue, which also looks at the job port through chain_soon
  assign short_issue = (chain_issue && chain_gen.log2_size == 3'd2)
      || (bg_busy && !chain_issue && bg_gen.log2_size == 3'd2 && !wide_q && bg_short_ok);
  assign bg_free = !bg_busy || (bg_issue && bg_last);
  assign bg_room = 2'(bg_busy) + 2'(spare_valid) + 2'(setup_bg) - 2'(bg_issue && bg_last) <= 2'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_busy <= 1'b0;
      bg_busy <= 1'b0;
      spare_valid <= 1'b0;
      chain_beat <= '0;
      bg_beat <= '0;
      wide_q <= 1'b0;
    end else begin
      wide_q <= (chain_issue && chain_gen.log2_size == 3'd5)
          || (bg_issue && bg_gen.log2_size == 3'd5);
      if (setup_q[0].valid && setup_q[0].chain) begin
        chain_busy <= 1'b1;
        chain_beat <= '0;
      end else if (chain_issue) begin
        chain_busy <= chain_beat != chain_gen.last_beat;
        chain_beat <= chain_beat + BeatIdxW'(1);
      end
      if (bg_issue) bg_beat <= bg_beat + BeatIdxW'(1);
      if (bg_free) begin
        bg_busy <= spare_valid || setup_bg;
        bg_beat <= '0;
        spare_valid <= spare_valid && setup_bg;
      end else if (setup_bg) begin
        spare_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_q[0].valid && setup_q[0].chain) chain_gen <= loaded;
    if (bg_free) bg_gen <= spare_valid ? spare_gen : loaded;
    if (setup_bg && (spare_valid || !bg_free)) spare_gen <= loaded;
  end

  // Beat of this cycle
  gen_t cur;
  logic [BeatIdxW-1:0] beat;
  logic active;

  assign cur = chain_issue ? chain_gen : bg_gen;
  assign beat = chain_issue ? chain_beat : bg_beat;
  assign active = chain_issue || bg_issue;

  // Original cache read of the current beat
  always_comb begin
    logic [4:0] first_row;
    logic [2:0] first_col4;
    case (cur.log2_size)
      3'd2: begin
        first_row  = '0;
        first_col4 = '0;
      end
      3'd3: begin
        first_row  = 5'({beat[1:0], 1'b0});
        first_col4 = '0;
      end
      3'd4: begin
        first_row  = 5'(beat[3:0]);
        first_col4 = '0;
      end
      default: begin
        first_row  = beat[5:1];
        first_col4 = {beat[0], 2'b00};
      end
    endcase
    cache_req.valid = active;
    cache_req.region = cur.region;
    cache_req.comp = cur.comp;
    cache_req.row = {cur.y4, 2'b00} + 6'(first_row);
    cache_req.col4 = cur.x4 + 4'(first_col4);
    cache_req.log2_size = cur.log2_size;
  end

  // Reference samples of every position in the beat. The next job may load the
  // generator while this beat is still in the second stage, so everything that
  // stage needs is picked and registered here.
  typedef struct packed {
    kind_e kind;
    logic [2:0] log2_size;
    logic bit_depth_10;
    logic dc_filter;
    logic hor_filter;
    logic ver_filter;
    sample_t dc;
    sample_t corner;
    sample_t left_first;
    sample_t above_first;
    sample_t left_end;
    sample_t above_end;
  } beat_job_t;

  beat_job_t job_q;
  logic [BeatElems-1:0][4:0] x_q;
  logic [BeatElems-1:0][4:0] y_q;
  sample_t [BeatElems-1:0] near_q;
  sample_t [BeatElems-1:0] far_q;
  sample_t [BeatElems-1:0] left_q2;
  sample_t [BeatElems-1:0] above_q2;
  logic [BeatElems-1:0][4:0] frac_q;
  beat_t tag_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      logic [9:0] pos;
      logic [5:0] along;
      logic [4:0] across;
      logic signed [12:0] projection;
      logic [ExtIdxW-1:0] idx;
      pos = row_beat_pos(cur.log2_size, beat, e);
      x_q[e] <= pos[4:0];
      y_q[e] <= pos[9:5];
      along = cur.vertical ? 6'(pos[9:5]) + 6'd1 : 6'(pos[4:0]) + 6'd1;
      across = cur.vertical ? pos[4:0] : pos[9:5];
      projection = 13'(signed'({1'b0, along})) * 13'(cur.angle);
      idx = ExtIdxW'(13'(projection >>> 5) + 13'(across) + 13'd1 + 13'(ExtLow));
      near_q[e] <= cur.ext[idx];
      far_q[e] <= cur.ext[idx+ExtIdxW'(1)];
      frac_q[e] <= projection[4:0];
      left_q2[e] <= cur.left[pos[9:5]];
      above_q2[e] <= cur.above[pos[4:0]];
    end
    job_q.kind <= cur.kind;
    job_q.log2_size <= cur.log2_size;
    job_q.bit_depth_10 <= cur.bit_depth_10;
    job_q.dc_filter <= cur.dc_filter;
    job_q.hor_filter <= cur.hor_filter;
    job_q.ver_filter <= cur.ver_filter;
    job_q.dc <= cur.dc;
    job_q.corner <= cur.corner;
    job_q.left_first <= cur.left[0];
    job_q.above_first <= cur.above[0];
    job_q.left_end <= cur.left[6'd1<<cur.log2_size];
    job_q.above_end <= cur.above[6'd1<<cur.log2_size];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q.valid <= active;
      tag_q.first <= beat == '0;
      tag_q.last <= beat == cur.last_beat;
      tag_q.index <= beat;
      tag_q.log2_size <= cur.log2_size;
      tag_q.bit_depth_10 <= cur.bit_depth_10;
      tag_q.dst <= cur.dst;
      tag_q.ctx <= cur.ctx;
    end
  end

  // Prediction of the beat
  localparam int unsigned WideW = SampleW + 8;

  sample_t [BeatElems-1:0] pred;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      logic [WideW-1:0] sum;
      logic [WideW-1:0] planar_sum;
      logic [WideW-1:0] three_dc;
      logic signed [WideW-1:0] edge_value;
      logic signed [SampleW+1:0] delta;
      sum = '0;
      planar_sum = '0;
      delta = '0;
      edge_value = '0;
      three_dc = WideW'(job_q.dc) + WideW'({job_q.dc, 1'b0});
      pred[e] = job_q.dc;
      case (job_q.kind)
        KindPlanar: begin
          planar_sum = ((WideW'(left_q2[e]) + WideW'(above_q2[e]) + WideW'(1))
                        << job_q.log2_size)
              + WideW'(6'(x_q[e]) + 6'd1) * (WideW'(job_q.above_end) - WideW'(left_q2[e]))
              + WideW'(6'(y_q[e]) + 6'd1) * (WideW'(job_q.left_end) - WideW'(above_q2[e]));
          pred[e] = SampleW'(planar_sum >> (job_q.log2_size + 3'd1));
        end
        KindDc: begin
          if (job_q.dc_filter && x_q[e] == '0 && y_q[e] == '0) begin
            pred[e] = SampleW'((WideW'(left_q2[e]) + WideW'({job_q.dc, 1'b0})
                               + WideW'(above_q2[e]) + WideW'(2)) >> 2);
          end else if (job_q.dc_filter && y_q[e] == '0) begin
            pred[e] = SampleW'((WideW'(above_q2[e]) + three_dc + WideW'(2)) >> 2);
          end else if (job_q.dc_filter && x_q[e] == '0) begin
            pred[e] = SampleW'((WideW'(left_q2[e]) + three_dc + WideW'(2)) >> 2);
          end
        end
        default: begin
          sum = WideW'(6'd32 - 6'(frac_q[e])) * WideW'(near_q[e])
              + WideW'(frac_q[e]) * WideW'(far_q[e]) + WideW'(16);
          pred[e] = SampleW'(sum >> 5);
          if (job_q.ver_filter && x_q[e] == '0) begin
            delta = signed'({2'b00, left_q2[e]}) - signed'({2'b00, job_q.corner});
            edge_value = signed'(WideW'(job_q.above_first)) + WideW'(delta >>> 1);
            pred[e] = clip_sample(20'(edge_value), job_q.bit_depth_10);
          end
          if (job_q.hor_filter && y_q[e] == '0) begin
            delta = signed'({2'b00, above_q2[e]}) - signed'({2'b00, job_q.corner});
            edge_value = signed'(WideW'(job_q.left_first)) + WideW'(delta >>> 1);
            pred[e] = clip_sample(20'(edge_value), job_q.bit_depth_10);
          end
        end
      endcase
    end
  end

  // Original samples arrive with the positions, one cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) beat_out <= '0;
    else beat_out <= tag_q;
    pred_out <= pred;
    orig_out <= cache_data;
  end

endmodule
