// Reconstruction of a beat, its squared error against the original and the edge
// samples handed back to the tree. The SSE and the edges of a job are reported
// once, two cycles after its last residual beat. Background and chain beats may
// interleave, so each class gathers its own, and a one-beat block uses neither.
module tpz_rdo_recon
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  beat_t                                beat_in,
    input  coef_t   [BeatElems-1:0]              res_in,
    input  sample_t [BeatElems-1:0]              pred_in,
    input  sample_t [BeatElems-1:0]              orig_in,
    output beat_t                                beat_out,
    output sample_t [BeatElems-1:0]              recon_out,
    output logic                                 done,
    output ctx_t                                 done_ctx,
    output logic    [     SseW-1:0]              sse,
    output logic    [         31:0][SampleW-1:0] bottom,
    output logic    [         31:0][SampleW-1:0] right
);

  localparam int unsigned Stages = 2;
  localparam int unsigned EdgeStages = 1;
  localparam int unsigned SquareW = 20;
  localparam int unsigned BeatSseW = 24;

  typedef logic signed [SampleW:0] diff_t;

  beat_t beat_q[Stages];

  sample_t [BeatElems-1:0] recon_q;
  logic [SseW-1:0] block_sse_q;
  logic [1:0][SseW-1:0] sse_acc;
  logic class_sel;
  logic gather;

  assign class_sel = beat_q[0].ctx[CtxW-1];
  assign gather = beat_q[0].valid && !(beat_q[0].first && beat_q[0].last);

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Stages; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < Stages; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // Reconstruction and its error against the original
  diff_t [BeatElems-1:0] diff_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      sample_t sample;
      sample = clip_sample(20'(signed'({1'b0, pred_in[e]})) + 20'(res_in[e]), beat_in.bit_depth_10);
      recon_q[e] <= sample;
      diff_q[e]  <= diff_t'({1'b0, orig_in[e]}) - diff_t'({1'b0, sample});
    end
  end

  assign beat_out  = beat_q[0];
  assign recon_out = recon_q;

  // Edges of the block, gathered over its beats and then carried down a short
  // pipeline stage, because 4x4 jobs end every cycle and report a cycle later
  logic [1:0][31:0][SampleW-1:0] right_acc;
  logic [1:0][31:0][SampleW-1:0] bottom_acc;
  logic [31:0][SampleW-1:0] right_next;
  logic [31:0][SampleW-1:0] bottom_next;
  logic [EdgeStages-1:0][31:0][SampleW-1:0] right_pipe;
  logic [EdgeStages-1:0][31:0][SampleW-1:0] bottom_pipe;

  always_comb begin
    right_next  = beat_q[0].first ? '0 : right_acc[class_sel];
    bottom_next = beat_q[0].first ? '0 : bottom_acc[class_sel];
    case (beat_q[0].log2_size)
      3'd2: begin
        for (int y = 0; y < 4; y++) right_next[y] = recon_q[4*y+3];
        for (int x = 0; x < 4; x++) bottom_next[x] = recon_q[12+x];
      end
      3'd3: begin
        right_next[{beat_q[0].index[3:0], 1'b0}] = recon_q[7];
        right_next[{beat_q[0].index[3:0], 1'b1}] = recon_q[15];
        for (int x = 0; x < 8; x++) bottom_next[x] = recon_q[8+x];
      end
      3'd4: begin
        right_next[beat_q[0].index[4:0]] = recon_q[15];
        for (int x = 0; x < 16; x++) bottom_next[x] = recon_q[x];
      end
      default: begin
        if (beat_q[0].index[0]) right_next[beat_q[0].index[5:1]] = recon_q[15];
        for (int x = 0; x < 16; x++) bottom_next[{beat_q[0].index[0], 4'(x)}] = recon_q[x];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (gather) begin
      right_acc[class_sel]  <= right_next;
      bottom_acc[class_sel] <= bottom_next;
    end
    right_pipe[0]  <= right_next;
    bottom_pipe[0] <= bottom_next;
    for (int stage = 1; stage < EdgeStages; stage++) begin
      right_pipe[stage]  <= right_pipe[stage-1];
      bottom_pipe[stage] <= bottom_pipe[stage-1];
    end
  end

  // Squares summed over the beat and the block. The products and the running
  // sum are one carry-save tree with a single carry-propagate add.
  always_ff @(posedge clk) begin
    logic [BeatSseW-1:0] beat_sum;
    logic [ SquareW-1:0] square;
    beat_sum = '0;
    for (int e = 0; e < BeatElems; e++) begin
      square   = SquareW'(diff_q[e] * diff_q[e]);
      beat_sum = beat_sum + BeatSseW'(square);
    end
    block_sse_q <= (beat_q[0].first ? '0 : sse_acc[class_sel]) + SseW'(beat_sum);
    if (gather) sse_acc[class_sel] <= (beat_q[0].first ? '0 : sse_acc[class_sel]) + SseW'(beat_sum);
  end

  // Report
  assign done = beat_q[Stages-1].valid && beat_q[Stages-1].last;
  assign done_ctx = beat_q[Stages-1].ctx;
  assign sse = block_sse_q;
  assign bottom = bottom_pipe[EdgeStages-1];
  assign right = right_pipe[EdgeStages-1];

endmodule
