// Tupiza-IMD shared types and constants
package tpz_pkg;

  // Picture and CTU geometry
  localparam int unsigned CtuLog2 = 6;
  localparam int unsigned CtuSize = 64;
  localparam int unsigned MaxWidth = 4096;
  localparam int unsigned MaxHeight = 2160;
  localparam int unsigned MinWidth = 64;
  localparam int unsigned MinHeight = 64;
  localparam int unsigned WidthW = 13;
  localparam int unsigned HeightW = 12;
  localparam int unsigned CtuXW = 6;
  localparam int unsigned CtuYW = 6;

  // Samples and coefficients
  localparam int unsigned SampleW = 10;
  localparam int unsigned LevelW = 16;
  localparam int unsigned QpW = 6;
  localparam int unsigned MaxQp = 51;
  localparam int unsigned ModeW = 6;
  localparam int unsigned NumModes = 35;
  localparam logic [ModeW-1:0] ModePlanar = 6'd0;
  localparam logic [ModeW-1:0] ModeDc = 6'd1;
  localparam logic [ModeW-1:0] ModeHor = 6'd10;
  localparam logic [ModeW-1:0] ModeVer = 6'd26;
  localparam logic [ModeW-1:0] ModeDiag = 6'd34;

  // Configuration ring
  localparam int unsigned RingDepth = 10;
  localparam int unsigned TagW = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PicIdW = 16;
  localparam int unsigned NumBanks = 2;

  // Source ring: five slots of one CTU each, 32 samples per word
  localparam int unsigned NumSlots = 5;
  localparam int unsigned SlotW = 3;
  localparam int unsigned SrcWordSamples = 32;
  localparam int unsigned SrcWordW = SrcWordSamples * SampleW;
  localparam int unsigned SrcWords = 192;
  localparam int unsigned SrcAddrW = 8;
  localparam int unsigned SrcCbBase = 128;
  localparam int unsigned SrcCrBase = 160;

  // Downsampled companion: 16 samples per word
  localparam int unsigned DsWordSamples = 16;
  localparam int unsigned DsWordW = DsWordSamples * SampleW;
  localparam int unsigned DsWords = 96;
  localparam int unsigned DsAddrW = 7;
  localparam int unsigned DsCbBase = 64;
  localparam int unsigned DsCrBase = 80;

  // Final CTU store: one word per 4x4 block
  localparam int unsigned BlkSamples = 16;
  localparam int unsigned BlkReconW = BlkSamples * SampleW;
  localparam int unsigned BlkLevelW = BlkSamples * LevelW;
  localparam int unsigned FsWords = 384;
  localparam int unsigned FsAddrW = 9;
  localparam int unsigned FsCbBase = 256;
  localparam int unsigned FsCrBase = 320;
  localparam int unsigned NumLanes = 2;

  // Decision list: one entry per CU or transform-tree node
  localparam int unsigned DlEntries = 512;
  localparam int unsigned DlAddrW = 9;

  // Candidate store: every PU of depths 0 to 4
  localparam int unsigned NumPus = 341;
  localparam int unsigned PuIdxW = 9;
  localparam int unsigned MaxRdoCands = 3;
  localparam int unsigned MaxRmdCands = 10;

  // CUs of depths 0 to 2 carry a rough split choice, by PU index
  localparam int unsigned NarrowPus = 21;
  localparam int unsigned NarrowPuW = 5;

  // Search settings: PU depths 0 to 4, depth 4 being NxN of an 8x8 CU
  localparam int unsigned NumDepths = 5;
  localparam int unsigned DepthW = 3;
  localparam int unsigned MaxDepth = 4;
  localparam int unsigned RmdCapW = 4;
  localparam int unsigned RdoCountW = 2;
  localparam int unsigned GuardW = 16;
  localparam int unsigned SplitMarginW = 4;

  // Lowest legal GUARD_FALLBACK: 64 fallbacks of an 8x8 CU and the loop exit,
  // 34 each for 2Nx2N and 48 for NxN alone
  localparam int unsigned GuardFloor = 64 * 34 + 8;
  localparam int unsigned GuardFloorNxn = 64 * 48 + 8;
  localparam int unsigned NominalW = 16;

  // Reference samples of a block up to 32x32: 2N left, corner, 2N above
  localparam int unsigned MaxRefs = 129;
  localparam int unsigned JobIdW = 8;
  localparam int unsigned RefUnits = 33;

  // 4x4 loop store: slots per lane, and the five reference units of a 4x4 block
  // in substitution order (below-left, left, above-left corner, above, above-right)
  localparam int unsigned LoopSlots = 16;
  localparam int unsigned LoopSlotW = 4;
  localparam int unsigned LoopUnits = 5;

  // Rate tables: Q4 bit costs, lambdas in Q8
  localparam int unsigned CostW = 8;
  localparam int unsigned NumCosts = 36;
  localparam int unsigned LambdaRdoW = 24;
  localparam int unsigned LambdaRmdW = 16;
  localparam int unsigned NumQps = 52;
  localparam int unsigned SseW = 32;
  localparam int unsigned CtuDistW = 36;
  localparam int unsigned RateW = 24;

  // Cost table indices
  typedef enum logic [5:0] {
    CostSplitCu0 = 6'd0,
    CostSplitCu1 = 6'd1,
    CostPart2Nx2N = 6'd2,
    CostPartNxN = 6'd3,
    CostPrevFlag1 = 6'd4,
    CostPrevFlag0 = 6'd5,
    CostMpmIdx0 = 6'd6,
    CostMpmIdx1 = 6'd7,
    CostMpmIdx2 = 6'd8,
    CostRemMode = 6'd9,
    CostChromaDm = 6'd10,
    CostChromaOther = 6'd11,
    CostSplitTu0 = 6'd12,
    CostSplitTu1 = 6'd13,
    CostCbfLuma0 = 6'd14,
    CostCbfLuma1 = 6'd15,
    CostCbfChroma0 = 6'd16,
    CostCbfChroma1 = 6'd17,
    CostLevel0 = 6'd18,
    CostLevelEsc = 6'd34,
    CostReserved = 6'd35
  } cost_idx_e;

  typedef enum logic [0:0] {
    FmtP010 = 1'b0,
    FmtPlanar8 = 1'b1
  } src_format_e;

  typedef enum logic [1:0] {
    CompY  = 2'd0,
    CompCb = 2'd1,
    CompCr = 2'd2
  } comp_e;

  typedef logic [SampleW-1:0] sample_t;
  typedef logic signed [LevelW-1:0] level_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [ModeW-1:0] mode_t;
  typedef logic [QpW-1:0] qp_t;
  typedef logic [CostW-1:0] cost_t;

  // Per-picture configuration, one ring entry
  typedef struct packed {
    logic [PicIdW-1:0] pic_id;
    logic [WidthW-1:0] width;
    logic [HeightW-1:0] height;
    src_format_e format;
    logic bit_depth_10;
    logic bank;
    qp_t qp;
    logic signed [4:0] cb_qp_offset;
    logic signed [4:0] cr_qp_offset;
    logic [39:0] base_y;
    logic [39:0] base_cb;
    logic [39:0] base_cr;
    logic [15:0] stride_y;
    logic [15:0] stride_c;
    logic [DepthW-1:0] depth_min;
    logic [DepthW-1:0] depth_max;
    logic tu_split;
    logic strong_smooth;
    logic rough_split;
    logic [SplitMarginW-1:0] split_margin;
    logic [NumDepths-1:0][RmdCapW-1:0] rmd_cap;
    logic [NumDepths-1:0][RdoCountW-1:0] rdo_count;
    logic [GuardW-1:0] guard_split;
    logic [GuardW-1:0] guard_fallback;
  } cfg_t;

  // One bank of rate tables
  typedef struct packed {
    logic [NumQps-1:0][LambdaRdoW-1:0] lambda_rdo;
    logic [NumQps-1:0][LambdaRmdW-1:0] lambda_rmd;
    logic [NumCosts-1:0][CostW-1:0] cost;
  } tables_t;

  // CTU descriptor, handed from stage to stage
  typedef struct packed {
    tag_t tag;
    logic [CtuXW-1:0] ctu_x;
    logic [CtuYW-1:0] ctu_y;
    qp_t qp;
    logic first;
    logic last;
    slot_t slot;
  } ctu_desc_t;

  // Preprocessing result of one CTU
  typedef struct packed {
    logic [15:0][2:0] depth_min;
    logic [15:0] depth_two;
    logic [15:0] region_empty;
    logic [15:0][1:0] tu_depth_max;
    logic [4:0][1:0][ModeW-1:0] seed;
  } pre_res_t;

  // Rough split choice of a CU of depth 0 to 2, from the rough costs of its CTU
  typedef enum logic [1:0] {
    NarrowNone    = 2'd0,
    NarrowUnsplit = 2'd1,
    NarrowSplit   = 2'd2
  } narrow_e;

  // Candidate store entry of one PU
  typedef struct packed {
    logic [1:0] count;
    logic [MaxRdoCands-1:0][ModeW-1:0] mode;
  } cand_t;

  // Reference unit of a 4x4 luma job taken from an earlier loop job's reconstruction
  typedef struct packed {
    logic take;
    logic lane;
    logic [LoopSlotW-1:0] slot;
  } splice_t;

  // Lane job: one transform block of one component with one mode. The lane
  // writes its reconstruction and levels into the scratch buffer named by scratch at the
  // block's final store addresses, or a loop job into its loop slot; chain jobs go ahead
  // of background blocks. ctu names the original cache half of the job's CTU.
  typedef struct packed {
    logic [JobIdW-1:0] id;
    tag_t tag;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2_size;
    mode_t mode;
    qp_t qp;
    logic chain;
    logic scratch;
    logic ctu;
    logic loop;
    logic [LoopSlotW-1:0] loop_slot;
    logic [LoopUnits-1:0] avail;
    splice_t [LoopUnits-1:0] splice;
    logic [MaxRefs-1:0][SampleW-1:0] refs;
  } job_t;

  // Copy of one square region of a lane's scratch buffer into the final store, or of
  // one loop slot into the final store word of a 4x4 luma block
  typedef struct packed {
    logic from_loop;
    logic [LoopSlotW-1:0] loop_slot;
    logic scratch;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2_size;
    logic fs_half;
  } commit_t;

  // Lane result
  typedef struct packed {
    logic [JobIdW-1:0] id;
    logic [SseW-1:0] sse;
    logic [RateW-1:0] rate;
    logic cbf;
    logic [31:0][SampleW-1:0] bottom;
    logic [31:0][SampleW-1:0] right;
  } result_t;

  // Decision list entry kinds
  typedef enum logic [1:0] {
    DlCu = 2'd0,
    DlTt = 2'd1
  } dl_kind_e;

  // Decision list entry: a CU or one transform-tree node
  typedef struct packed {
    dl_kind_e kind;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2_size;
    logic [2:0] split_count;
    logic [3:0] split_bits;
    logic part_nxn;
    logic [3:0][ModeW-1:0] luma_mode;
    logic [2:0] chroma_idx;
    logic [2:0] trafo_depth;
    logic split_tu_coded;
    logic split_tu;
    logic cbf_cb_coded;
    logic cbf_cb;
    logic cbf_cr_coded;
    logic cbf_cr;
    logic cbf_luma_coded;
    logic cbf_luma;
    logic chroma_here;
  } dl_entry_t;

  // Handover of one encoded CTU from tpz_tree to tpz_out
  typedef struct packed {
    ctu_desc_t desc;
    logic fs_half;
    logic [DlAddrW-1:0] dl_count;
    logic [CtuDistW-1:0] distortion;
    logic [RateW-1:0] rate;
    logic [NominalW-1:0] nominal;
    logic guard_split_hit;
    logic guard_fallback_hit;
  } ctu_done_t;

  // Stream record types, bits 63:60 of a typed beat
  localparam logic [3:0] RecHdr = 4'h1;
  localparam logic [3:0] RecCu = 4'h2;
  localparam logic [3:0] RecTt = 4'h3;
  localparam logic [3:0] RecRes = 4'h4;
  localparam logic [3:0] RecStats = 4'h5;
  localparam logic [3:0] RecEnd = 4'hF;
  localparam logic [3:0] RecAbort = 4'hA;

  localparam int unsigned StreamW = 64;
  localparam int unsigned TuserW = 2;

  // Clip an integer to the sample range of the bit depth
  function automatic sample_t clip_sample(input logic signed [19:0] value,
                                          input logic bit_depth_10);
    logic signed [19:0] max_value;
    max_value = bit_depth_10 ? 20'sd1023 : 20'sd255;
    if (value < 0) return '0;
    if (value > max_value) return sample_t'(max_value);
    return sample_t'(value);
  endfunction

  // Most probable modes of a PU from its left and above candidates
  function automatic logic [2:0][ModeW-1:0] mpm_list(input mode_t cand_a, input mode_t cand_b);
    logic [2:0][ModeW-1:0] list;
    logic [ModeW-1:0] angle;
    angle = cand_a - 6'd2;
    if (cand_a == cand_b) begin
      if (cand_a < 6'd2) begin
        list[0] = ModePlanar;
        list[1] = ModeDc;
        list[2] = ModeVer;
      end else begin
        list[0] = cand_a;
        list[1] = 6'd2 + {1'b0, 5'(angle + 5'd31)};
        list[2] = 6'd2 + {1'b0, 5'(angle + 5'd1)};
      end
    end else begin
      list[0] = cand_a;
      list[1] = cand_b;
      if (cand_a != ModePlanar && cand_b != ModePlanar) list[2] = ModePlanar;
      else if (cand_a != ModeDc && cand_b != ModeDc) list[2] = ModeDc;
      else list[2] = ModeVer;
    end
    return list;
  endfunction

endpackage
