// Rough search types shared by the tpz_rmd modules
package tpz_rmd_pkg;
  import tpz_pkg::*;

  localparam int unsigned SatdW = 27;
  localparam int unsigned RateTermW = 16;
  localparam int unsigned JrmdW = SatdW + 1;
  localparam int unsigned ResidW = SampleW + 1;
  localparam int unsigned Lanes = SrcWordSamples;
  localparam int unsigned BeatW = 5;
  localparam int unsigned OrdW = 4;
  localparam int unsigned PuKW = 8;

  // Centred references: index 64 is p(-1, -1), 64 + 1 + x is p(x, -1) and
  // 64 - 1 - y is p(-1, y)
  localparam int unsigned CrefCount = 129;
  localparam int unsigned CrefCorner = 64;

  // Angular line: index 32 + k holds ref[k] for k = -32 .. 64
  localparam int unsigned LineCount = 97;
  localparam int unsigned LineZero = 32;

  typedef logic [CrefCount-1:0][SampleW-1:0] cref_t;
  typedef logic [Lanes-1:0][SampleW-1:0] beat_samples_t;
  typedef logic signed [Lanes-1:0][ResidW-1:0] beat_resid_t;

  // One predicted block: a PU, or a 32x32 quadrant of a 64x64 PU
  typedef struct packed {
    logic [DepthW-1:0] depth;
    logic [PuKW-1:0] pu_k;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2_size;
    logic first;
    logic last;
    logic finish;
  } block_t;

  // Block context handed from the gather to the scoring side
  typedef struct packed {
    block_t block;
    logic [1:0] third;
    cref_t plain;
    cref_t smooth;
    sample_t dc;
  } ctx_t;

  // Candidate tag carried beside the beats. A 4x4 beat carries two candidates,
  // mode in lanes 0-15 and pair_mode in lanes 16-31 when pair is set. The four
  // 4x4 PUs of an 8x8 CU share two original words, two PUs a word, so sub
  // picks the word and its half.
  typedef struct packed {
    mode_t mode;
    mode_t pair_mode;
    logic pair;
    logic [1:0] sub;
    logic [OrdW-1:0] ordinal;
    logic [2:0] log2_size;
    logic [BeatW-1:0] beat;
    logic [1:0] third;
    logic half_satd;
    logic beat_last;
    logic block_first;
    logic block_last;
    logic pu_last;
  } cand_tag_t;

  // A PU by depth and z-scan index within its depth
  typedef struct packed {
    logic [DepthW-1:0] depth;
    logic [PuKW-1:0]   pu_k;
  } pu_t;

  localparam logic [4:0][PuIdxW-1:0] PuBase = {9'd85, 9'd21, 9'd5, 9'd1, 9'd0};

  // Beats of one candidate on one block: a beat holds 32 samples
  function automatic logic [BeatW:0] beats_of(input logic [2:0] log2_size);
    case (log2_size)
      3'd5: return 6'd32;
      3'd4: return 6'd8;
      3'd3: return 6'd2;
      default: return 6'd1;
    endcase
  endfunction

  // Ring step on the angular modes 2 .. 34
  function automatic mode_t ring_step(input mode_t mode, input logic signed [2:0] step);
    logic signed [6:0] value;
    value = 7'(signed'({1'b0, mode})) - 7'sd2 + 7'(step);
    if (value < 0) value = value + 7'sd33;
    else if (value >= 7'sd33) value = value - 7'sd33;
    return mode_t'(value + 7'sd2);
  endfunction

endpackage
