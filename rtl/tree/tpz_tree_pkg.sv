// Types shared by the tpz_tree submodules
package tpz_tree_pkg;
  import tpz_pkg::*;

  // Scratch slots: lane in bit 0, buffer in bit 1; map 4 is the final map
  localparam int unsigned ScratchSlots = 4;
  localparam int unsigned MapW = 3;
  localparam logic [MapW-1:0] FinalMap = 3'd4;
  localparam int unsigned AccW = 3;
  localparam int unsigned NumAccs = 8;
  localparam int unsigned CbfIdxW = 4;
  localparam int unsigned DistW = 36;
  localparam int unsigned CostSumW = 24;
  localparam int unsigned JW = 56;
  localparam int unsigned FlightW = 4;

  // Loop slots of each lane: NxN PUs in 0 to 7, the transform split trial of
  // an 8x8 CU in 8 to 11 on the lane of scratch slot 3
  localparam logic [LoopSlotW-1:0] TrialLoopSlot = 4'd8;

  // Nominal costs of the encoder schedule, by depth of the CU (64x64 first)
  localparam int unsigned NomW = 20;
  typedef logic [NomW-1:0] nom_t;
  typedef nom_t [3:0] nom_row_t;

  localparam nom_t DecisionCost = 20'd4;
  localparam nom_row_t FullChain = {20'd34, 20'd70, 20'd282, 20'd1064};
  localparam nom_row_t FullChainSplit = {20'd48, 20'd128, 20'd338, 20'd1288};
  localparam nom_row_t FullBeats = {20'd28, 20'd112, 20'd416, 20'd1408};
  localparam nom_row_t FullBeatsSplit = {20'd32, 20'd192, 20'd640, 20'd2304};
  localparam nom_row_t FallbackChain = {20'd34, 20'd70, 20'd216, 20'd852};
  localparam nom_row_t FallbackBeats = {20'd6, 20'd24, 20'd96, 20'd384};

  // 8x8 CU with NxN beside 2Nx2N, and NxN alone
  localparam nom_t BothChain = 20'd48;
  localparam nom_t BothBeats = 20'd54;
  localparam nom_t NxnChain = 20'd48;
  localparam nom_t NxnBeats = 20'd26;
  localparam nom_t NxnFallbackChain = 20'd48;
  localparam nom_t NxnFallbackBeats = 20'd6;

  // One job as the evaluation asks for it
  typedef struct packed {
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2;
    mode_t mode;
    logic [1:0] slot;
    logic chain;
    logic [MapW-1:0] src;
    logic [3:0] cu_x4;
    logic [3:0] cu_y4;
    logic [2:0] cu_log2;
    logic trial;
    logic [MapW-1:0] trial_src;
    logic [3:0] trial_x4;
    logic [3:0] trial_y4;
    logic [2:0] trial_log2;
    logic [CbfIdxW-1:0] cbf_idx;
    logic loop;
    logic [LoopSlotW-1:0] loop_slot;
    logic spec;
    splice_t [LoopUnits-1:0] splice;
  } req_t;

  // What comes back to the evaluation with a result
  typedef struct packed {
    logic [CbfIdxW-1:0] cbf_idx;
    comp_e comp;
    logic [1:0] slot;
    logic loop;
    logic [LoopSlotW-1:0] loop_slot;
    logic spec;
    logic [SseW-1:0] sse;
    logic [RateW-1:0] rate;
    logic cbf;
  } done_t;

  // Chosen chroma of a hypothesis
  typedef struct packed {
    logic [1:0] slot;
    logic loop;
    logic [LoopSlotW-1:0] loop_slot;
    logic [1:0][15:0] cbf;
    logic [2:0] idx;
  } chroma_pick_t;

  // One hypothesis as finalize needs it
  typedef struct packed {
    logic part_nxn;
    logic [1:0] luma_slot;
    logic [3:0][1:0] blk_slot;
    logic [3:0] blk_loop;
    logic [3:0][LoopSlotW-1:0] blk_loop_slot;
    logic [3:0] split;
    logic [15:0] luma_cbf;
    chroma_pick_t chroma;
    logic [3:0][ModeW-1:0] mode;
    logic [DistW-1:0] distortion;
    logic [CostSumW-1:0] rate;
  } hyp_t;

  // Square region of one component, for commits and overlap checks
  typedef struct packed {
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2;
  } region_t;

  function automatic logic overlap(input region_t a, input region_t b);
    logic [4:0] a_end_x;
    logic [4:0] a_end_y;
    logic [4:0] b_end_x;
    logic [4:0] b_end_y;
    a_end_x = {1'b0, a.x4} + (5'd1 << (a.log2 - 3'd2));
    a_end_y = {1'b0, a.y4} + (5'd1 << (a.log2 - 3'd2));
    b_end_x = {1'b0, b.x4} + (5'd1 << (b.log2 - 3'd2));
    b_end_y = {1'b0, b.y4} + (5'd1 << (b.log2 - 3'd2));
    return a.comp == b.comp && {1'b0, a.x4} < b_end_x && {1'b0, b.x4} < a_end_x
        && {1'b0, a.y4} < b_end_y && {1'b0, b.y4} < a_end_y;
  endfunction

endpackage
