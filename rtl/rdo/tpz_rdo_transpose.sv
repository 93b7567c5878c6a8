// Turns beats of rows into beats of columns (or back) with a fixed delay.
// Every incoming beat is stored in the line named by a free-running cycle count,
// and the block is read out 16 cycles after its first beat whatever its size, so
// the spacing of the beats is kept and blocks of different sizes never collide.
module tpz_rdo_transpose
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter int unsigned ElemW = CoefW
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  beat_t                            beat_in,
    input  logic  [BeatElems-1:0][ElemW-1:0] data_in,
    output beat_t                            beat_out,
    output logic  [BeatElems-1:0][ElemW-1:0] data_out
);

  localparam int unsigned Lines = 2 * MaxBeats;
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned ReadDelay = MaxBeats;

  logic [LineW-1:0] write_line;
  logic [Lines-1:0][BeatElems-1:0][ElemW-1:0] store;
  beat_t beat_q[TransposeLatency];
  logic [BeatElems-1:0][ElemW-1:0] out_q;

  // Write by cycle count
  always_ff @(posedge clk) begin
    if (!rst_n) write_line <= '0;
    else write_line <= write_line + LineW'(1);
  end

  always_ff @(posedge clk) begin
    if (beat_in.valid) store[write_line] <= data_in;
  end

  // Tag pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < TransposeLatency; stage++) beat_q[stage] <= '0;
    end else begin
      beat_q[0] <= beat_in;
      for (int stage = 1; stage < TransposeLatency; stage++) beat_q[stage] <= beat_q[stage-1];
    end
  end

  // Read the block that started ReadDelay cycles ago
  logic [BeatIdxW-1:0] read_index;
  logic read_wide;
  logic [LineW-1:0] base;
  logic [1:0] pair;

  assign read_index = beat_q[ReadDelay-1].index;
  assign read_wide = beat_q[ReadDelay-1].log2_size == 3'd4;
  assign base = write_line - LineW'(ReadDelay) - LineW'(read_index);
  assign pair = read_index[1:0];

  // Pick the wanted columns of every line first, then rotate by the block base,
  // which keeps each output to a 32:1 select instead of one over the whole store
  logic [Lines-1:0][ElemW-1:0] wide_pick;
  logic [Lines-1:0][3:0][ElemW-1:0] pair_pick;

  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      wide_pick[line] = store[line][read_index];
      for (int pick = 0; pick < 4; pick++) begin
        pair_pick[line][pick] = store[line][{pick[1], pair, pick[0]}];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      if (read_wide) begin
        out_q[e] <= wide_pick[base+LineW'(e)];
      end else begin
        out_q[e] <= pair_pick[base+LineW'((e%8)/2)][2*((e%8)%2)+e/8];
      end
    end
  end

  assign beat_out = beat_q[TransposeLatency-1];
  assign data_out = out_q;

endmodule
