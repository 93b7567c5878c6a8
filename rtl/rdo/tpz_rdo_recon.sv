// Reconstruction of a beat, its squared error against the original and the edge
// samples handed back to the tree. The SSE and the edges of a job are reported
// once, three cycles after its last beat.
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

  localparam int unsigned Stages = 4;
  localparam int unsigned EdgeStages = 3;
  localparam int unsigned SquareW = 20;
  localparam int unsigned BeatSseW = 24;

  typedef logic signed [SampleW:0] diff_t;

  beat_t beat_q[Stages];

  sample_t [BeatElems-1:0] recon_q;
  sample_t [BeatElems-1:0] orig_q;
  logic [BeatElems-1:0][SquareW-1:0] square_q;
  logic [BeatSseW-1:0] beat_sse_q;
  logic [SseW-1:0] block_sse_q;

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Stages; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < Stages; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // Reconstruction
  always_ff @(posedge clk) begin
    orig_q <= orig_in;
    for (int e = 0; e < BeatElems; e++) begin
      recon_q[e] <=
          clip_sample(20'(signed'({1'b0, pred_in[e]})) + 20'(res_in[e]), beat_in.bit_depth_10);
    end
  end

  assign beat_out  = beat_q[0];
  assign recon_out = recon_q;

  // Edges of the block, gathered over its beats and then carried down a short
  // pipeline, because 4x4 jobs end every cycle and report three cycles later
  logic [31:0][SampleW-1:0] right_acc;
  logic [31:0][SampleW-1:0] bottom_acc;
  logic [31:0][SampleW-1:0] right_next;
  logic [31:0][SampleW-1:0] bottom_next;
  logic [EdgeStages-1:0][31:0][SampleW-1:0] right_pipe;
  logic [EdgeStages-1:0][31:0][SampleW-1:0] bottom_pipe;

  always_comb begin
    right_next  = beat_q[0].first ? '0 : right_acc;
    bottom_next = beat_q[0].first ? '0 : bottom_acc;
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
    if (beat_q[0].valid) begin
      right_acc  <= right_next;
      bottom_acc <= bottom_next;
    end
    right_pipe[0]  <= right_next;
    bottom_pipe[0] <= bottom_next;
    for (int stage = 1; stage < EdgeStages; stage++) begin
      right_pipe[stage]  <= right_pipe[stage-1];
      bottom_pipe[stage] <= bottom_pipe[stage-1];
    end
  end

  // Squared error
  diff_t [BeatElems-1:0] diff;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      diff[e] = diff_t'({1'b0, orig_q[e]}) - diff_t'({1'b0, recon_q[e]});
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) square_q[e] <= SquareW'(diff[e] * diff[e]);
  end

  always_ff @(posedge clk) begin
    logic [BeatSseW-1:0] beat_sum;
    beat_sum = '0;
    for (int e = 0; e < BeatElems; e++) beat_sum = beat_sum + BeatSseW'(square_q[e]);
    beat_sse_q <= beat_sum;
  end

  // Sum over the block
  always_ff @(posedge clk) begin
    if (beat_q[2].first) block_sse_q <= SseW'(beat_sse_q);
    else block_sse_q <= block_sse_q + SseW'(beat_sse_q);
  end

  // Report
  assign done = beat_q[Stages-1].valid && beat_q[Stages-1].last;
  assign done_ctx = beat_q[Stages-1].ctx;
  assign sse = block_sse_q;
  assign bottom = bottom_pipe[EdgeStages-1];
  assign right = right_pipe[EdgeStages-1];

endmodule
