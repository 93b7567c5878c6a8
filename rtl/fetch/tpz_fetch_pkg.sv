// Types and helpers shared by the tpz_fetch submodules
package tpz_fetch_pkg;
  import tpz_pkg::*;

  // AXI read side
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned OutstandingW = 4;
  localparam int unsigned BurstBeatsW = 9;
  localparam int unsigned ChunkBeatsW = 11;
  localparam int unsigned RowBeatsW = 5;
  localparam logic [BurstBeatsW-1:0] MaxBurstBeats = 9'd256;
  localparam logic [SlotW-1:0] SingleSlot = 3'd1;
  localparam logic [SlotW-1:0] PairSlots = 3'd2;

  // Size of an edge CTU in steps of 8 luma columns or rows, 7 for a whole CTU
  localparam int unsigned EdgeCodeW = 3;
  localparam logic [EdgeCodeW-1:0] FullCode = 3'd7;

  // Segment table: one entry per row segment of one or two CTUs
  localparam int unsigned SegDepth = 8;
  localparam int unsigned SegIdxW = 3;
  localparam int unsigned SegPtrW = SegIdxW + 1;

  // Row assembly and downsampling
  localparam int unsigned RowSamples = 2 * SrcWordSamples;
  localparam int unsigned RowW = 6;
  localparam int unsigned HsumW = SampleW + 1;

  typedef enum logic [1:0] {
    PlaneY  = 2'd0,
    PlaneC1 = 2'd1,
    PlaneC2 = 2'd2
  } plane_e;

  // Row kinds handed to a lane; planar Cr sits in word 0 like planar Cb
  typedef enum logic [1:0] {
    RowY = 2'd0,
    RowCb = 2'd1,
    RowCr = 2'd2,
    RowCbCr = 2'd3
  } row_kind_e;

  // What the read-data side needs of a segment
  typedef struct packed {
    logic pair;
    slot_t slot_a;
    slot_t slot_b;
    src_format_e format;
    logic bit_depth_10;
    logic [EdgeCodeW-1:0] width_code;
    logic [EdgeCodeW-1:0] height_code;
  } seg_layout_t;

  typedef struct packed {
    tag_t tag;
    logic [CtuXW-1:0] ctu_x;
    logic [CtuYW-1:0] ctu_y;
    qp_t qp;
    logic first;
    logic last;
    seg_layout_t layout;
  } seg_t;

  // Beats of one CTU row of a plane, for a CTU of 8 * (width_code + 1) luma columns. A P010
  // beat holds 8 luma columns in either plane, a planar beat 16 luma or 32 chroma-plane columns.
  function automatic logic [3:0] part_beats(input src_format_e format, input logic chroma,
                                            input logic [EdgeCodeW-1:0] width_code);
    if (format == FmtP010) return 4'(width_code) + 4'd1;
    if (chroma) return 4'(width_code[2]) + 4'd1;
    return 4'(width_code[2:1]) + 4'd1;
  endfunction

  // Beats of one segment row of a plane
  function automatic logic [RowBeatsW-1:0] row_beats(input src_format_e format, input logic pair,
                                                     input logic chroma,
                                                     input logic [EdgeCodeW-1:0] width_code);
    logic [RowBeatsW-1:0] first_part;
    first_part = pair ? RowBeatsW'(part_beats(format, chroma, FullCode)) : '0;
    return first_part + RowBeatsW'(part_beats(format, chroma, width_code));
  endfunction

  function automatic plane_e next_plane(input plane_e plane);
    return (plane == PlaneY) ? PlaneC1 : PlaneC2;
  endfunction

  function automatic logic is_last_plane(input src_format_e format, input plane_e plane);
    return (format == FmtP010) ? (plane == PlaneC1) : (plane == PlaneC2);
  endfunction

  // Rows of a plane inside the picture, minus one
  function automatic logic [RowW-1:0] plane_last_row(input logic chroma,
                                                     input logic [EdgeCodeW-1:0] height_code);
    return chroma ? {1'b0, height_code, 2'b11} : {height_code, 3'b111};
  endfunction

endpackage
