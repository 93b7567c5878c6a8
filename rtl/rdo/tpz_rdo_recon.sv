// Reconstruction of a beat, its squared error against the original and the edge
// samples handed back to the tree. The SSE and the edges of a job are reported
// once, after its last beat. Edges are collected in two buffers by job parity
// because the next job starts writing before the report of the current one.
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

  localparam int unsigned Stages = 5;
  localparam int unsigned SquareW = 20;
  localparam int unsigned QuadW = 22;
  localparam int unsigned BeatSseW = 24;

  typedef logic signed [SampleW:0] diff_t;

  beat_t beat_q[Stages];
  logic parity_q[Stages];
  logic parity;

  sample_t [BeatElems-1:0] recon_q;
  sample_t [BeatElems-1:0] orig_q;
  logic [BeatElems-1:0][SquareW-1:0] square_q;
  logic [3:0][QuadW-1:0] quad_q;
  logic [BeatSseW-1:0] beat_sse_q;
  logic [SseW-1:0] block_sse_q;
  logic [1:0][31:0][SampleW-1:0] bottom_q;
  logic [1:0][31:0][SampleW-1:0] right_q;

  // Tag pipeline and job parity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Stages; stage++) beat_q[stage] <= '0;
      for (int stage = 0; stage < Stages; stage++) parity_q[stage] <= 1'b0;
      parity <= 1'b0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < Stages; stage++) beat_q[stage] <= beat_q[stage-1];
      if (beat_in.valid && beat_in.first) parity <= ~parity;
      parity_q[0] <= (beat_in.valid && beat_in.first) ? ~parity : parity;
      for (int stage = 1; stage < Stages; stage++) parity_q[stage] <= parity_q[stage-1];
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

  // Edges of the block
  always_ff @(posedge clk) begin
    if (beat_q[0].valid) begin
      if (beat_q[0].first) right_q[parity_q[0]] <= '0;
      if (beat_q[0].log2_size == 3'd4) begin
        right_q[parity_q[0]][beat_q[0].index] <= recon_q[15];
      end else begin
        right_q[parity_q[0]][{beat_q[0].index, 1'b0}] <= recon_q[7];
        right_q[parity_q[0]][{beat_q[0].index, 1'b1}] <= recon_q[15];
      end
      if (beat_q[0].last) begin
        bottom_q[parity_q[0]] <= '0;
        for (int x = 0; x < 16; x++) begin
          if (beat_q[0].log2_size == 3'd4) bottom_q[parity_q[0]][x] <= recon_q[x];
          else if (x < 8) bottom_q[parity_q[0]][x] <= recon_q[8+x];
        end
      end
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
    for (int quad = 0; quad < 4; quad++) begin
      quad_q[quad] <= QuadW'(square_q[4*quad]) + QuadW'(square_q[4*quad+1])
          + QuadW'(square_q[4*quad+2]) + QuadW'(square_q[4*quad+3]);
    end
    beat_sse_q <= BeatSseW'(quad_q[0]) + BeatSseW'(quad_q[1]) + BeatSseW'(quad_q[2])
        + BeatSseW'(quad_q[3]);
  end

  // Sum over the block
  always_ff @(posedge clk) begin
    if (beat_q[3].first) block_sse_q <= SseW'(beat_sse_q);
    else block_sse_q <= block_sse_q + SseW'(beat_sse_q);
  end

  // Report
  always_ff @(posedge clk) begin
    if (!rst_n) done <= 1'b0;
    else done <= beat_q[4].valid && beat_q[4].last;
    done_ctx <= beat_q[4].ctx;
    sse <= block_sse_q;
    bottom <= bottom_q[parity_q[4]];
    right <= right_q[parity_q[4]];
  end

endmodule
