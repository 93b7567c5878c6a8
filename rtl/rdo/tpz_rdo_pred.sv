// Intra prediction of one job, a beat per cycle, with the original cache read of
// the same beat. A short setup pipeline smooths the references, forms the DC
// value and the filtered edge, and then loads the beat generator. The lane spaces
// its accepts so that a load never lands on a job that is still generating.
module tpz_rdo_pred
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    accept,
    input  logic       [  MaxRefs-1:0][SampleW-1:0] refs_in,
    input  mode_t                                   mode_in,
    input  logic       [          2:0]              log2_size_in,
    input  comp_e                                   comp_in,
    input  logic       [          3:0]              x4_in,
    input  logic       [          3:0]              y4_in,
    input  ctx_t                                    ctx_in,
    input  logic                                    bit_depth_10_in,
    output cache_req_t                              cache_req,
    output logic                                    read_done,
    output logic                                    read_done_chroma,
    output logic                                    read_done_region,
    output beat_t                                   beat_out,
    output sample_t    [BeatElems-1:0]              pred_out
);

  localparam int unsigned SetupStages = 4;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic bit_depth_10;
    logic [2:0] log2_size;
    comp_e comp;
    mode_t mode;
    logic [3:0] x4;
    logic [3:0] y4;
  } setup_t;

  setup_t setup_q[SetupStages];

  // Job registers
  logic [MaxRefs-1:0][SampleW-1:0] refs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q[0].valid <= 1'b0;
    end else begin
      setup_q[0].valid <= accept;
    end
    setup_q[0].ctx <= ctx_in;
    setup_q[0].bit_depth_10 <= bit_depth_10_in;
    setup_q[0].log2_size <= log2_size_in;
    setup_q[0].comp <= comp_in;
    setup_q[0].mode <= mode_in;
    setup_q[0].x4 <= x4_in;
    setup_q[0].y4 <= y4_in;
    if (accept) refs_q <= refs_in;
  end

  always_ff @(posedge clk) begin
    for (int stage = 1; stage < SetupStages; stage++) begin
      if (!rst_n) setup_q[stage].valid <= 1'b0;
      else setup_q[stage].valid <= setup_q[stage-1].valid;
      setup_q[stage].ctx <= setup_q[stage-1].ctx;
      setup_q[stage].bit_depth_10 <= setup_q[stage-1].bit_depth_10;
      setup_q[stage].log2_size <= setup_q[stage-1].log2_size;
      setup_q[stage].comp <= setup_q[stage-1].comp;
      setup_q[stage].mode <= setup_q[stage-1].mode;
      setup_q[stage].x4 <= setup_q[stage-1].x4;
      setup_q[stage].y4 <= setup_q[stage-1].y4;
    end
  end

  // Reference smoothing
  logic smooth;
  logic [ModeW-1:0] distance;
  logic [ModeW-1:0] threshold;
  logic [MaxRefs-1:0][SampleW-1:0] refs_smooth_q;
  logic [7:0] last_ref;

  always_comb begin
    logic [ModeW-1:0] to_vertical;
    logic [ModeW-1:0] to_horizontal;
    to_vertical = (setup_q[0].mode > ModeVer) ? setup_q[0].mode - ModeVer
                                              : ModeVer - setup_q[0].mode;
    to_horizontal = (setup_q[0].mode > ModeHor) ? setup_q[0].mode - ModeHor
                                                : ModeHor - setup_q[0].mode;
    distance = (to_vertical < to_horizontal) ? to_vertical : to_horizontal;
    case (setup_q[0].log2_size)
      3'd3: threshold = 6'd7;
      3'd4: threshold = 6'd1;
      default: threshold = 6'd0;
    endcase
    smooth = (setup_q[0].comp == CompY) && (setup_q[0].mode != ModeDc)
        && (setup_q[0].log2_size != 3'd2) && (distance > threshold);
    last_ref = 8'(4 << setup_q[0].log2_size);
  end

  always_ff @(posedge clk) begin
    refs_smooth_q[0] <= refs_q[0];
    refs_smooth_q[MaxRefs-1] <= refs_q[MaxRefs-1];
    for (int i = 1; i < MaxRefs - 1; i++) begin
      if (smooth && 8'(i) < last_ref) begin
        refs_smooth_q[i] <= SampleW'((12'(refs_q[i-1]) + {1'b0, refs_q[i], 1'b0}
                                      + 12'(refs_q[i+1]) + 12'd2) >> 2);
      end else begin
        refs_smooth_q[i] <= refs_q[i];
      end
    end
  end

  // DC sums and edge neighbours, left(y) = refs[2N-1-y], above(x) = refs[2N+1+x]
  localparam int unsigned GroupW = SampleW + 3;

  logic [3:0][GroupW-1:0] group_sum;
  logic [3:0][GroupW-1:0] group_sum_q;
  sample_t [15:0] left_q;
  sample_t [15:0] above_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 16; i++) begin
      if (setup_q[1].log2_size == 3'd4) begin
        left_q[i]  <= refs_smooth_q[31-i];
        above_q[i] <= refs_smooth_q[33+i];
      end else begin
        left_q[i]  <= refs_smooth_q[15-i];
        above_q[i] <= refs_smooth_q[17+i];
      end
    end
    group_sum_q <= group_sum;
  end

  always_comb begin
    group_sum = '0;
    for (int i = 0; i < 8; i++) begin
      if (setup_q[1].log2_size == 3'd4) begin
        group_sum[0] = group_sum[0] + GroupW'(refs_smooth_q[16+i]);
        group_sum[1] = group_sum[1] + GroupW'(refs_smooth_q[24+i]);
        group_sum[2] = group_sum[2] + GroupW'(refs_smooth_q[33+i]);
        group_sum[3] = group_sum[3] + GroupW'(refs_smooth_q[41+i]);
      end else begin
        group_sum[0] = group_sum[0] + GroupW'(refs_smooth_q[8+i]);
        group_sum[2] = group_sum[2] + GroupW'(refs_smooth_q[17+i]);
      end
    end
  end

  // DC value
  localparam int unsigned TotalW = SampleW + 6;

  sample_t dc_q;
  sample_t [15:0] left_d_q;
  sample_t [15:0] above_d_q;

  logic [TotalW-1:0] total;

  assign total = TotalW'(group_sum_q[0]) + TotalW'(group_sum_q[1]) + TotalW'(group_sum_q[2])
      + TotalW'(group_sum_q[3]) + (TotalW'(1) << setup_q[2].log2_size);

  always_ff @(posedge clk) begin
    dc_q <= SampleW'(total >> (setup_q[2].log2_size + 3'd1));
    left_d_q <= left_q;
    above_d_q <= above_q;
  end

  // Filtered first row and column, luma DC below 32x32
  localparam int unsigned EdgeW = SampleW + 3;

  logic edge_filter;
  sample_t corner;
  sample_t [15:0] edge_top;
  sample_t [15:0] edge_left;

  always_comb begin
    logic [EdgeW-1:0] three_dc;
    three_dc = EdgeW'(dc_q) + EdgeW'({dc_q, 1'b0});
    edge_filter = (setup_q[3].comp == CompY) && (setup_q[3].mode == ModeDc)
        && (setup_q[3].log2_size < 3'd5);
    corner = SampleW'((EdgeW'(left_d_q[0]) + EdgeW'({dc_q, 1'b0}) + EdgeW'(above_d_q[0])
                      + EdgeW'(2)) >> 2);
    for (int i = 0; i < 16; i++) begin
      edge_top[i]  = SampleW'((EdgeW'(above_d_q[i]) + three_dc + EdgeW'(2)) >> 2);
      edge_left[i] = SampleW'((EdgeW'(left_d_q[i]) + three_dc + EdgeW'(2)) >> 2);
    end
  end

  // Beat generator
  logic active;
  logic [BeatIdxW-1:0] beat;
  logic [BeatIdxW-1:0] last_beat;
  ctx_t gen_ctx;
  logic gen_bit_depth_10;
  logic [2:0] gen_log2_size;
  logic gen_chroma;
  logic gen_region;
  logic [4:0] gen_row;
  logic [2:0] gen_group;
  logic gen_filter;
  sample_t gen_dc;
  sample_t gen_corner;
  sample_t [15:0] gen_top;
  sample_t [15:0] gen_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      beat   <= '0;
    end else if (setup_q[3].valid) begin
      active <= 1'b1;
      beat   <= '0;
    end else if (active) begin
      active <= beat != last_beat;
      beat   <= beat + BeatIdxW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (setup_q[3].valid) begin
      last_beat <= (setup_q[3].log2_size == 3'd4) ? BeatIdxW'(15) : BeatIdxW'(3);
      gen_ctx <= setup_q[3].ctx;
      gen_bit_depth_10 <= setup_q[3].bit_depth_10;
      gen_log2_size <= setup_q[3].log2_size;
      gen_chroma <= setup_q[3].comp != CompY;
      gen_region <= (setup_q[3].comp == CompY) ? setup_q[3].x4[3] : setup_q[3].comp == CompCr;
      gen_row <= {setup_q[3].y4[2:0], 2'b00};
      gen_group <= setup_q[3].x4[2:0];
      gen_filter <= edge_filter;
      gen_dc <= dc_q;
      gen_corner <= corner;
      gen_top <= edge_top;
      gen_left <= edge_left;
    end
  end

  // Cache read of the current beat
  always_comb begin
    cache_req.valid = active;
    cache_req.chroma = gen_chroma;
    cache_req.region = gen_region;
    cache_req.row = (gen_log2_size == 3'd4) ? gen_row + 5'(beat) : gen_row + {beat[3:0], 1'b0};
    cache_req.group = gen_group;
    cache_req.log2_size = gen_log2_size;
  end

  assign read_done = active && (beat == last_beat);
  assign read_done_chroma = gen_chroma;
  assign read_done_region = gen_region;

  // DC prediction of the current beat
  sample_t [BeatElems-1:0] pred;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      int unsigned x;
      int unsigned y;
      if (gen_log2_size == 3'd4) begin
        x = e;
        y = int'(beat);
      end else begin
        x = e % 8;
        y = 2 * int'(beat) + e / 8;
      end
      if (gen_filter && x == 0 && y == 0) pred[e] = gen_corner;
      else if (gen_filter && y == 0) pred[e] = gen_top[x];
      else if (gen_filter && x == 0) pred[e] = gen_left[y];
      else pred[e] = gen_dc;
    end
  end

  beat_t beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      beat_q.valid <= active;
      beat_q.first <= beat == '0;
      beat_q.last <= beat == last_beat;
      beat_q.index <= beat;
      beat_q.log2_size <= gen_log2_size;
      beat_q.bit_depth_10 <= gen_bit_depth_10;
      beat_q.ctx <= gen_ctx;
    end
    pred_out <= pred;
  end

  assign beat_out = beat_q;

endmodule
