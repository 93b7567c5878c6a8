// Rate of a transform block from its levels: table cost of every level plus the
// coded block flag. The sum is accumulated over the beats of a job and reported
// once, after its last beat. Background and chain beats may interleave, so each
// class keeps its own sum, and a one-beat block touches neither.
module tpz_rdo_rate
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  beat_t                 beat_in,
    input  coef_t [BeatElems-1:0] level_in,
    input  cost_t [ NumCosts-1:0] cost_in,
    input  logic                  luma_in,
    output logic                  done,
    output ctx_t                  done_ctx,
    output logic  [    RateW-1:0] rate,
    output logic                  cbf
);

  localparam int unsigned Stages = 3;
  localparam int unsigned LevelCostW = 13;
  localparam int unsigned BeatCostW = 17;
  localparam int unsigned EscapeAt = 15;

  beat_t beat_q[Stages];
  cost_t [1:0] cbf_cost_q[Stages];

  logic [BeatElems-1:0][3:0] small_q;
  logic [BeatElems-1:0] escape_q;
  logic [BeatElems-1:0][3:0] escape_len_q;
  logic [BeatElems-1:0] nonzero_q;
  cost_t [EscapeAt:0] level_cost_q;
  cost_t escape_cost_q;

  logic [BeatElems-1:0][LevelCostW-1:0] cost_q;
  logic [1:0] nonzero_stage_q;
  logic [BeatCostW-1:0] beat_cost_q;
  logic [1:0][RateW-1:0] block_q;
  logic [1:0] block_nonzero_q;

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Stages; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < Stages; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    cbf_cost_q[0] <= luma_in ? {cost_in[CostCbfLuma1], cost_in[CostCbfLuma0]}
                             : {cost_in[CostCbfChroma1], cost_in[CostCbfChroma0]};
    for (int stage = 1; stage < Stages; stage++) cbf_cost_q[stage] <= cbf_cost_q[stage-1];
  end

  // Level magnitude and escape length
  function automatic logic [3:0] bit_length(input logic [14:0] value);
    logic [3:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < 15; bit_index++) begin
      if (value[bit_index]) length = 4'(bit_index + 1);
    end
    return length;
  endfunction

  logic [BeatElems-1:0][15:0] magnitude;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      magnitude[e] = level_in[e][CoefW-1] ? 16'(-level_in[e]) : 16'(level_in[e]);
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a <= EscapeAt; a++) level_cost_q[a] <= cost_in[int'(CostLevel0)+a];
    escape_cost_q <= cost_in[CostLevelEsc];
    for (int e = 0; e < BeatElems; e++) begin
      nonzero_q[e] <= magnitude[e] != '0;
      escape_q[e] <= magnitude[e] >= 16'(EscapeAt);
      small_q[e] <= magnitude[e][3:0];
      escape_len_q[e] <= bit_length(15'(magnitude[e] - 16'(EscapeAt)));
    end
  end

  // Cost of every level
  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      if (escape_q[e]) begin
        cost_q[e] <= LevelCostW'(level_cost_q[EscapeAt])
            + LevelCostW'(escape_cost_q) * LevelCostW'(escape_len_q[e]);
      end else begin
        cost_q[e] <= LevelCostW'(level_cost_q[small_q[e]]);
      end
    end
    nonzero_stage_q[0] <= |nonzero_q;
  end

  // Sum over the beat
  always_ff @(posedge clk) begin
    logic [BeatCostW-1:0] beat_sum;
    beat_sum = '0;
    for (int e = 0; e < BeatElems; e++) beat_sum = beat_sum + BeatCostW'(cost_q[e]);
    beat_cost_q <= beat_sum;
    nonzero_stage_q[1] <= nonzero_stage_q[0];
  end

  // Sum over the block, with the coded block flag cost at the last beat
  always_ff @(posedge clk) begin
    logic [RateW-1:0] total;
    logic nonzero;
    logic class_sel;
    class_sel = beat_q[2].ctx[CtxW-1];
    total = (beat_q[2].first ? '0 : block_q[class_sel]) + RateW'(beat_cost_q);
    nonzero = (!beat_q[2].first && block_nonzero_q[class_sel]) || nonzero_stage_q[1];
    if (beat_q[2].valid && !(beat_q[2].first && beat_q[2].last)) begin
      block_q[class_sel] <= total;
      block_nonzero_q[class_sel] <= nonzero;
    end
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= beat_q[2].valid && beat_q[2].last;
    end
    done_ctx <= beat_q[2].ctx;
    cbf <= nonzero;
    rate <= nonzero ? total + RateW'(cbf_cost_q[2][1]) : RateW'(cbf_cost_q[2][0]);
  end

endmodule
