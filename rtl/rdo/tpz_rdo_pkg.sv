// Types, constants and tables shared by the RDO lanes
package tpz_rdo_pkg;
  import tpz_pkg::*;

  // Beats of 16 elements, up to 64 per block
  localparam int BeatElems = 16;
  localparam int CoefW = 16;
  localparam int MaxBeats = 64;
  localparam int BeatIdxW = 6;

  // Job contexts of one lane, background jobs in the lower half and chain jobs
  // in the upper half, so the top bit of a context names its class
  localparam int CtxDepth = 32;
  localparam int CtxW = 5;
  localparam int ClassCtx = 16;
  localparam int ClassCtxW = 4;

  // Stage latencies in cycles, a 32-point pass taking one cycle more
  localparam int FwdLatency = 3;
  localparam int InvLatency = 3;
  localparam int TransposeExtra = 0;
  localparam int QuantLatency = 2;
  localparam int DequantLatency = 1;
  localparam int ReconLatency = 1;
  localparam int ResultLatency = 0;
  localparam int WidePassExtra = 1;
  localparam int ShortFwdLatency = 2;
  localparam int ShortInvLatency = 2;

  // First prediction beat to result valid with the result port ready. A block of
  // n beats passes the prediction and both transposers in n cycles each.
  localparam int LaneFixed = 2 * FwdLatency + 2 * TransposeExtra + QuantLatency
      + DequantLatency + 2 * InvLatency + ReconLatency + ResultLatency;
  localparam int LaneWideExtra = 4 * WidePassExtra;

  // A 4x4 block skips the long passes and its one beat through each transposer
  localparam int LaneShortGain = 2 * FwdLatency + 2 * InvLatency + 2 - ShortFwdLatency
      - ShortInvLatency;

  // A chain 32x32 block is read out of the first transposer two cycles before
  // its last beat is in. Each column beat needs only row beats written by then,
  // and the one it needs soonest is forwarded in the cycle it is written.
  localparam int ChainEarlyRead = 2;

  // Transposer entries per bank: a ring for background blocks and one for chain
  // blocks. Background blocks need three 32x32 blocks of room to keep one a beat.
  localparam int TurnBgEntries = 192;
  localparam int TurnChainEntries = 64;
  localparam int TurnDepth = TurnBgEntries + TurnChainEntries;
  localparam int TurnAddrW = 8;
  localparam int TurnBlocks = 8;

  // Prediction and original kept for reconstruction, background and chain regions
  localparam int KeepBgBeats = 256;
  localparam int KeepChainBeats = 128;
  localparam int KeepAddrW = 9;

  // Cycles ahead that the schedule tracks chain reads of each transposer
  localparam int TurnHorizon = 136;
  localparam int UnturnHorizon = 210;
  /* verilator lint_off UNUSEDPARAM */
  // Read by the checker, the testbenches and schedules outside the lanes. A job
  // taken on a free lane with its sources ready has its first prediction beat
  // LaneFirstBeat cycles after the accept, on the block path and the loop path
  // alike, and a chain job does so with background blocks in flight too. The
  // latencies run from that beat to the result, and a loop job's first beat
  // comes LaneLoopTurn cycles after the first beat of the job it splices from.
  localparam int LaneFirstBeat = 4;
  localparam int LaneLoopTurn = 9;
  localparam int LaneLatency4x4 = LaneFixed + 3 - LaneShortGain;
  localparam int LaneLatency8x8 = LaneFixed + 12;
  localparam int LaneLatency16x16 = LaneFixed + 48;
  localparam int LaneLatency32x32 = LaneFixed + 192 + LaneWideExtra - ChainEarlyRead;
  /* verilator lint_on UNUSEDPARAM */

  // Original cache: four banks of two halves of 4-sample quads, two CTUs
  localparam int CacheBanks = 4;
  localparam int QuadW = 4 * SampleW;
  localparam int CacheCtuWords = 192;
  localparam int CacheDepth = 2 * CacheCtuWords;
  localparam int CacheAddrW = 9;

  // Lane scratch: eight banks of 4x4 block words, two buffers
  localparam int ScratchBanks = 8;
  localparam int ScratchBufWords = 48;
  localparam int ScratchDepth = 2 * ScratchBufWords;
  localparam int ScratchAddrW = 7;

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
    logic dst;
    ctx_t ctx;
  } beat_t;

  // Loop path: contexts of one lane, reference samples of a 4x4 block, and
  // words of one CU in the original store (four luma 4x4 blocks, Cb, Cr)
  localparam int LoopCtxDepth = 16;
  localparam int LoopCtxW = 4;
  localparam int LoopRefs = 17;
  localparam int LoopOrigWords = 6;
  localparam int LoopOrigWordW = 3;

  // Original cache read of one beat: top-left quad and block size
  typedef struct packed {
    logic valid;
    logic region;
    comp_e comp;
    logic [5:0] row;
    logic [3:0] col4;
    logic [2:0] log2_size;
  } cache_req_t;

  // Loop store as one lane shows it to the other: per slot, whether the newest
  // loop job named there has its reconstruction, and that block's right column
  // and bottom row. A slot whose reconstruction is being written this cycle
  // already shows ready with the new edges.
  typedef struct packed {
    logic [LoopSlots-1:0] ready;
    logic [LoopSlots-1:0][3:0][SampleW-1:0] right;
    logic [LoopSlots-1:0][3:0][SampleW-1:0] bottom;
  } loop_link_t;

  // Quantizer settings of one job
  typedef struct packed {
    logic [14:0] scale;
    logic [4:0]  qbits;
  } quant_par_t;

  // Dequantizer settings of one job, the shifts by Qp'/6 and bdShift merged
  typedef struct packed {
    logic [10:0] scale;
    logic left;
    logic [3:0] amount;
  } dequant_par_t;

  // Scratch placement of one job
  typedef struct packed {
    logic buf_sel;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
  } place_t;

  // Beats of a block of log2 size 2 to 5
  function automatic logic [BeatIdxW:0] block_beats(input logic [2:0] log2_size);
    case (log2_size)
      3'd2: return 7'd1;
      3'd3: return 7'd4;
      3'd4: return 7'd16;
      default: return 7'd64;
    endcase
  endfunction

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

  // Entry (u, k) of an odd row u as the index of its magnitude among the
  // products of tpz_rdo_odd_products, and its sign
  function automatic int dct_odd_index(input int size_log2, input int u, input int k);
    int angle;
    angle = ((u << (5 - size_log2)) * (2 * k + 1)) % 128;
    if (angle >= 96) angle = 128 - angle;
    else if (angle >= 64) angle = angle - 64;
    else if (angle >= 32) angle = 64 - angle;
    return (angle >> (5 - size_log2)) / 2;
  endfunction

  function automatic bit dct_negative(input int size_log2, input int u, input int k);
    return dct_coef(size_log2, u, k) < 0;
  endfunction

  // Entry (u, k) of the 4x4 DST matrix
  function automatic int dst_coef(input int u, input int k);
    case (4 * u + k)
      0: return 29;
      1: return 55;
      2: return 74;
      3: return 84;
      4: return 74;
      5: return 74;
      6: return 0;
      7: return -74;
      8: return 84;
      9: return -29;
      10: return -74;
      11: return 55;
      12: return 55;
      13: return -84;
      14: return 74;
      default: return -29;
    endcase
  endfunction

  // intraPredAngle of an angular mode
  function automatic logic signed [6:0] pred_angle(input mode_t mode);
    case (mode)
      6'd2, 6'd34: return 7'sd32;
      6'd3, 6'd33: return 7'sd26;
      6'd4, 6'd32: return 7'sd21;
      6'd5, 6'd31: return 7'sd17;
      6'd6, 6'd30: return 7'sd13;
      6'd7, 6'd29: return 7'sd9;
      6'd8, 6'd28: return 7'sd5;
      6'd9, 6'd27: return 7'sd2;
      6'd11, 6'd25: return -7'sd2;
      6'd12, 6'd24: return -7'sd5;
      6'd13, 6'd23: return -7'sd9;
      6'd14, 6'd22: return -7'sd13;
      6'd15, 6'd21: return -7'sd17;
      6'd16, 6'd20: return -7'sd21;
      6'd17, 6'd19: return -7'sd26;
      6'd18: return -7'sd32;
      default: return 7'sd0;
    endcase
  endfunction

  // invAngle of a mode with a negative angle
  function automatic logic signed [13:0] inv_angle(input mode_t mode);
    case (mode)
      6'd11, 6'd25: return -14'sd4096;
      6'd12, 6'd24: return -14'sd1638;
      6'd13, 6'd23: return -14'sd910;
      6'd14, 6'd22: return -14'sd630;
      6'd15, 6'd21: return -14'sd482;
      6'd16, 6'd20: return -14'sd390;
      6'd17, 6'd19: return -14'sd315;
      default: return -14'sd256;
    endcase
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

  // Position (row, column) in the block of element e of beat b, in row order
  function automatic logic [9:0] row_beat_pos(input logic [2:0] log2_size,
                                              input logic [BeatIdxW-1:0] beat, input int e);
    logic [4:0] x;
    logic [4:0] y;
    case (log2_size)
      3'd2: begin
        y = 5'(e / 4);
        x = 5'(e % 4);
      end
      3'd3: begin
        y = 5'({beat[1:0], 1'b0}) + 5'(e / 8);
        x = 5'(e % 8);
      end
      3'd4: begin
        y = 5'(beat[3:0]);
        x = 5'(e);
      end
      default: begin
        y = beat[5:1];
        x = {beat[0], 4'(e)};
      end
    endcase
    return {y, x};
  endfunction

endpackage
