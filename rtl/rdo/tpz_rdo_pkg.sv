// Types, constants and tables shared by the RDO lanes
package tpz_rdo_pkg;
  import tpz_pkg::*;

  // Beats of 16 elements
  localparam int BeatElems = 16;
  localparam int CoefW = 16;
  localparam int MaxBeats = 16;
  localparam int BeatIdxW = 4;

  // Job contexts of one lane
  localparam int CtxDepth = 32;
  localparam int CtxW = 5;

  // Stage latencies in cycles
  localparam int FwdLatency = 5;
  localparam int InvLatency = 4;
  localparam int TransposeLatency = 17;
  localparam int QuantLatency = 5;
  localparam int DequantLatency = 3;

  // Job accept to result valid, with the result port ready
  /* verilator lint_off UNUSEDPARAM */
  // Read by the checker and by schedules outside the lanes
  localparam int LaneLatency8x8 = 78;
  localparam int LaneLatency16x16 = 90;
  /* verilator lint_on UNUSEDPARAM */

  // Original cache
  localparam int CacheBanks = 4;
  localparam int CacheGroup = 4;
  localparam int CacheWordW = 2 * CacheGroup * SampleW;
  localparam int CacheDepth = 128;
  localparam int CacheAddrW = 7;

  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic [CtxW-1:0] ctx_t;

  // Tag travelling beside every beat
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [BeatIdxW-1:0] index;
    logic [2:0] log2_size;
    logic bit_depth_10;
    ctx_t ctx;
  } beat_t;

  // Original cache read of one beat
  typedef struct packed {
    logic valid;
    logic chroma;
    logic region;
    logic [4:0] row;
    logic [2:0] group;
    logic [2:0] log2_size;
  } cache_req_t;

  // Quantizer settings of one job
  typedef struct packed {
    logic [14:0] scale;
    logic [4:0]  qbits;
  } quant_par_t;

  // Dequantizer settings of one job
  typedef struct packed {
    logic [10:0] scale;
    logic [3:0]  per;
    logic [3:0]  bdshift;
  } dequant_par_t;

  // Final store placement of one job
  typedef struct packed {
    logic write_fs;
    logic fs_half;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
  } place_t;

  // Magnitudes of the 32-point DCT basis, index m for angle m*pi/64
  function automatic int dct_magnitude(input int m);
    case (m)
      0: return 64;
      1: return 90;
      2: return 90;
      3: return 90;
      4: return 89;
      5: return 88;
      6: return 87;
      7: return 85;
      8: return 83;
      9: return 82;
      10: return 80;
      11: return 78;
      12: return 75;
      13: return 73;
      14: return 70;
      15: return 67;
      16: return 64;
      17: return 61;
      18: return 57;
      19: return 54;
      20: return 50;
      21: return 46;
      22: return 43;
      23: return 38;
      24: return 36;
      25: return 31;
      26: return 25;
      27: return 22;
      28: return 18;
      29: return 13;
      30: return 9;
      31: return 4;
      default: return 0;
    endcase
  endfunction

  // Entry (u, k) of the N-point transMatrix, N = 1 << size_log2
  function automatic int dct_coef(input int size_log2, input int u, input int k);
    int angle;
    angle = ((u << (5 - size_log2)) * (2 * k + 1)) % 128;
    if (angle < 32) return dct_magnitude(angle);
    if (angle < 64) return -dct_magnitude(64 - angle);
    if (angle < 96) return -dct_magnitude(angle - 64);
    return dct_magnitude(128 - angle);
  endfunction

  // Qp' split into Qp'/6 and Qp'%6 by comparison
  function automatic logic [3:0] qp_per(input logic [5:0] qp);
    logic [3:0] per;
    per = '0;
    for (int step = 1; step <= 10; step++) begin
      if (qp >= 6'(6 * step)) per = 4'(step);
    end
    return per;
  endfunction

  function automatic logic [2:0] qp_rem(input logic [5:0] qp, input logic [3:0] per);
    logic [5:0] six_per;
    six_per = {per, 2'b0} + {1'b0, per, 1'b0};
    return 3'(qp - six_per);
  endfunction

  function automatic logic [14:0] quant_scale(input logic [2:0] rem);
    case (rem)
      3'd0: return 15'd26214;
      3'd1: return 15'd23302;
      3'd2: return 15'd20560;
      3'd3: return 15'd18396;
      3'd4: return 15'd16384;
      default: return 15'd14564;
    endcase
  endfunction

  function automatic logic [6:0] dequant_scale(input logic [2:0] rem);
    case (rem)
      3'd0: return 7'd40;
      3'd1: return 7'd45;
      3'd2: return 7'd51;
      3'd3: return 7'd57;
      3'd4: return 7'd64;
      default: return 7'd72;
    endcase
  endfunction

  // Chroma QP of the 4:2:0 mapping, qpi already clipped to -12 .. 57
  function automatic logic signed [6:0] chroma_qp(input logic signed [6:0] qpi);
    if (qpi < 7'sd30) return qpi;
    if (qpi > 7'sd43) return qpi - 7'sd6;
    case (qpi)
      7'sd30:  return 7'sd29;
      7'sd31:  return 7'sd30;
      7'sd32:  return 7'sd31;
      7'sd33:  return 7'sd32;
      7'sd34:  return 7'sd33;
      7'sd35:  return 7'sd33;
      7'sd36:  return 7'sd34;
      7'sd37:  return 7'sd34;
      7'sd38:  return 7'sd35;
      7'sd39:  return 7'sd35;
      7'sd40:  return 7'sd36;
      7'sd41:  return 7'sd36;
      7'sd42:  return 7'sd37;
      default: return 7'sd37;
    endcase
  endfunction

endpackage
