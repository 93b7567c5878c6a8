// Reference and original gather of the rough search
//
// For each block from the walk we read the above row (from our own above line
// in the top CTU row), the original rows and the left column, and pack the
// rows into a third of the original buffer as 32-sample beats. The raw
// references, centred on the corner, are loaded into the preparation while
// the reads of the next block go on. The four 4x4 PUs of an 8x8 CU are read
// as one 8x8 block, and their references are cut from it in one go, so the
// next reads can start while the four PUs are loaded one by one. After the
// last block of a CTU we save its right column and bottom row for the next
// CTUs.
module tpz_rmd_gather
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic  [  CtuXW-1:0] ctu_x,
    input logic  [  CtuYW-1:0] ctu_y,
    input slot_t               slot,
    input logic  [ WidthW-1:0] width,
    input logic  [HeightW-1:0] height,

    input  logic   block_valid,
    output logic   block_ready,
    input  block_t block_in,

    tpz_src_rd_if.reader src_rd,

    output logic                orig_wr_en,
    output logic [   BeatW+1:0] orig_wr_addr,
    output logic [SrcWordW-1:0] orig_wr_data,

    input  logic                  prep_idle,
    output logic                  load,
    output block_t                load_block,
    output logic   [         1:0] load_third,
    output cref_t                 load_refs,
    output logic   [RefUnits-1:0] load_avail
);

  localparam int unsigned LineWords = MaxWidth / SrcWordSamples;
  localparam int unsigned LineAddrW = $clog2(LineWords);
  localparam int unsigned WindowSamples = 3 * SrcWordSamples;
  localparam int unsigned SideMax = 2 * SrcWordSamples;

  typedef enum logic [2:0] {
    RIdle,
    RAbove,
    RRows,
    RDrain,
    RCapture,
    RLine,
    RLineDrain
  } read_state_e;

  typedef enum logic [2:0] {
    RdNone,
    RdAbove,
    RdOrig,
    RdLeft,
    RdCorner,
    RdColumn,
    RdBottom
  } read_e;

  read_state_e state;
  block_t blk;
  logic [1:0] third;
  logic [6:0] step;
  logic phase;
  logic [2:0] above_done;

  // Block geometry. A group of four 4x4 PUs reads like an 8x8 block, with the
  // left column down to the below-left of its third PU.
  localparam int unsigned GroupLeftRows = 12;

  logic group;
  logic [2:0] read_log2;
  logic [5:0] pos_x;
  logic [5:0] pos_y;
  logic [6:0] side;
  logic [6:0] left_rows;
  logic [6:0] row_end;
  logic [RefUnits-1:0] avail;

  assign group = blk.depth == 3'd4;
  assign read_log2 = group ? 3'd3 : blk.log2_size;
  assign pos_x = {blk.x4, 2'b00};
  assign pos_y = {blk.y4, 2'b00};
  assign side = 7'(1 << read_log2);

  tpz_rmd_avail u_avail (
      .x4       (blk.x4),
      .y4       (blk.y4),
      .log2_size(read_log2),
      .ctu_x    (ctu_x),
      .ctu_y    (ctu_y),
      .width    (width),
      .height   (height),
      .avail    (avail)
  );

  // Available left rows form a prefix of the column in whole 4-row units, so
  // we read only those and find their end with a priority encoder. The count
  // is also registered, because it follows the availability compares. The
  // first row is read at least two cycles after the block is taken, so it is
  // always ready.
  logic [6:0] left_count;

  always_comb begin
    logic [15:0] unit_ok;
    logic [ 4:0] unit_end;
    for (int u = 0; u < 16; u++) unit_ok[u] = avail[15-u];
    unit_end = 5'(side >> 1);
    for (int u = 15; u >= 0; u--) begin
      if (!unit_ok[u] && 7'(u) < (side >> 1)) unit_end = 5'(u);
    end
    left_count = (pos_x != '0) ? {unit_end, 2'b00} : '0;
    if (group && left_count > 7'(GroupLeftRows)) left_count = 7'(GroupLeftRows);
  end

  always_ff @(posedge clk) begin
    left_rows <= left_count;
    row_end   <= (left_count > side) ? left_count : side;
  end

  // Read issue
  logic do_orig;
  logic need_left;
  logic [6:0] row;
  logic signed [2:0] above_word;
  logic [2:0] above_needed;
  logic [2:0] above_left;
  logic [1:0] above_index;
  logic above_last;
  logic line_rd_en;
  logic [LineAddrW-1:0] line_rd_addr;
  logic line_wr_en;
  logic [LineAddrW-1:0] line_wr_addr;
  logic [SrcWordW-1:0] line_rd_data;
  read_e issue;

  // Above words: the one holding x, the one before it for the corner at x = 32
  // and the one after it when the row runs past it
  always_comb begin
    above_needed[0] = pos_x == 6'd32;
    above_needed[1] = 1'b1;
    above_needed[2] = 7'(pos_x[4:0]) + {side[5:0], 1'b0} > 7'd32 && (pos_y == '0 || !pos_x[5]);
    above_left = above_needed & ~above_done;
    above_index = above_left[0] ? 2'd0 : (above_left[1] ? 2'd1 : 2'd2);
    above_last = (above_left & ~(3'b001 << above_index)) == '0;
    above_word = 3'(signed'({2'b00, pos_x[5]})) - 3'sd1 + 3'(signed'({1'b0, above_index}));

    row = 7'(pos_y) + step;
    do_orig = !phase && step < side;
    need_left = pos_x != '0 && step < left_rows && (step >= side || pos_x[4:0] == '0);
  end

  always_comb begin
    issue = RdNone;
    src_rd.en = 1'b0;
    src_rd.addr = '0;
    line_rd_en = 1'b0;
    line_rd_addr = '0;
    case (state)
      RAbove: begin
        begin
          issue = RdAbove;
          if (pos_y == '0) begin
            line_rd_en   = 1'b1;
            line_rd_addr = LineAddrW'({ctu_x, 1'b0}) + LineAddrW'(above_word);
          end else begin
            src_rd.en   = 1'b1;
            src_rd.addr = SrcAddrW'({pos_y - 6'd1, above_word[0]});
          end
        end
      end
      RRows: begin
        src_rd.en = 1'b1;
        if (do_orig) begin
          issue = RdOrig;
          src_rd.addr = SrcAddrW'({row, pos_x[5]});
        end else begin
          issue = RdLeft;
          src_rd.addr = SrcAddrW'({row, pos_x[5] && pos_x[4:0] != '0});
        end
      end
      RLine: begin
        if (step == '0) begin
          issue = RdCorner;
          line_rd_en = 1'b1;
          line_rd_addr = LineAddrW'({ctu_x, 1'b1});
        end else if (step <= 7'd64) begin
          issue = RdColumn;
          src_rd.en = 1'b1;
          src_rd.addr = SrcAddrW'({step - 7'd1, 1'b1});
        end else begin
          issue = RdBottom;
          src_rd.en = 1'b1;
          src_rd.addr = SrcAddrW'(2 * (CtuSize - 1));
        end
      end
      default: ;
    endcase
  end

  assign src_rd.slot = slot;

  // Read responses
  read_e resp;
  logic [6:0] resp_step;
  logic [1:0] resp_word;

  always_ff @(posedge clk) begin
    if (!rst_n) resp <= RdNone;
    else resp <= issue;
  end

  always_ff @(posedge clk) begin
    resp_step <= step;
    resp_word <= above_index;
  end

  tpz_ram_1r1w #(
      .Depth(LineWords),
      .Width(SrcWordW)
  ) u_above_line (
      .clk    (clk),
      .wr_en  (line_wr_en),
      .wr_addr(line_wr_addr),
      .wr_data(src_rd.rdata),
      .rd_en  (line_rd_en),
      .rd_addr(line_rd_addr),
      .rd_data(line_rd_data)
  );

  sample_t [SrcWordSamples-1:0] src_samples;
  sample_t [SrcWordSamples-1:0] line_samples;
  sample_t [WindowSamples-1:0] window;
  sample_t [SideMax-1:0] left_raw;
  sample_t [CtuSize-1:0] right_column;
  sample_t saved_corner;
  sample_t [SrcWordSamples-1:0] stage;
  logic [4:0] left_select;

  assign src_samples  = src_rd.rdata;
  assign line_samples = line_rd_data;
  assign left_select  = 5'(pos_x - 6'd1);

  // Original rows packed into beats. The row is first shifted to the block's
  // column, then to its lanes in the beat. A group packs each 4x4 PU in raster
  // order, the left PU of a row pair in lanes 0-15 and the right one in 16-31.
  logic [9:0] lane_base;
  logic beat_full;
  sample_t [SrcWordSamples-1:0] aligned;
  sample_t [SrcWordSamples-1:0] stage_next;

  always_comb begin
    sample_t [SrcWordSamples-1:0] placed;
    logic [SrcWordSamples-1:0] row_lanes;
    aligned = src_samples;
    for (int level = 2; level < 5; level++) begin
      if (pos_x[level]) aligned = aligned >> (SampleW << level);
    end

    lane_base = 10'(resp_step) << blk.log2_size;
    beat_full = (lane_base[4:0] + 5'(side) == 5'd0) || resp_step == side - 7'd1;
    placed = aligned;
    for (int c = 0; c < SrcWordSamples; c++) row_lanes[c] = c < int'(side);
    for (int level = 3; level < 5; level++) begin
      if (lane_base[level]) begin
        placed = placed << (SampleW << level);
        row_lanes = row_lanes << (1 << level);
      end
    end

    stage_next = stage;
    if (group) begin
      beat_full = resp_step[1:0] == 2'd3;
      for (int c = 0; c < 8; c++) stage_next[{1'(c/4), resp_step[1:0], 2'(c)}] = aligned[c];
    end else begin
      for (int c = 0; c < SrcWordSamples; c++) begin
        if (row_lanes[c]) stage_next[c] = placed[c];
      end
    end
  end

  assign orig_wr_en   = resp == RdOrig && beat_full;
  assign orig_wr_addr = group ? {third, BeatW'(resp_step[2])} : {third, lane_base[9:5]};
  assign orig_wr_data = stage_next;

  // Column 3 and row 3 of a group, the inner references of its last three PUs
  sample_t [7:0] inner_column;
  sample_t [7:0] inner_row;

  always_ff @(posedge clk) begin
    if (resp == RdOrig && group) begin
      inner_column[resp_step[2:0]] <= aligned[3];
      if (resp_step == 7'd3) begin
        for (int c = 0; c < 8; c++) inner_row[c] <= aligned[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    case (resp)
      RdAbove: begin
        window[resp_word*SrcWordSamples+:SrcWordSamples] <= (pos_y == '0) ? line_samples
                                                                            : src_samples;
      end
      RdOrig: begin
        stage <= beat_full ? '0 : stage_next;
        if (pos_x[4:0] != '0) left_raw[resp_step[5:0]] <= src_samples[left_select];
      end
      RdLeft:   left_raw[resp_step[5:0]] <= src_samples[left_select];
      RdCorner: saved_corner <= line_samples[SrcWordSamples-1];
      RdColumn: right_column[6'(resp_step-7'd1)] <= src_samples[SrcWordSamples-1];
      default:  ;
    endcase
    if (state == RIdle) stage <= '0;
  end

  // The bottom row goes into the above line only after the corner read
  always_comb begin
    line_wr_en   = 1'b0;
    line_wr_addr = LineAddrW'({ctu_x, 1'b0});
    if (resp == RdColumn && resp_step == 7'd64) begin
      line_wr_en   = 1'b1;
      line_wr_addr = LineAddrW'({ctu_x, 1'b1});
    end else if (resp == RdBottom) begin
      line_wr_en = 1'b1;
    end
  end

  // Reference assembly, centred on the corner. The left column is the left
  // CTU's right column from the block's row on when the block is at x = 0,
  // and the above row starts 32 samples into the window after the block's x.
  // Both are shifts by a multiple of four. Entries past the block or past the
  // saved samples are never available, so they may hold anything.
  cref_t refs_raw;
  sample_t [SideMax-1:0] ref_left;
  sample_t [SideMax-1:0] ref_above;
  sample_t ref_corner;

  always_comb begin
    sample_t [CtuSize-1:0] column;
    sample_t [WindowSamples-1:0] above_row;
    column = right_column;
    above_row = window;
    for (int level = 2; level < 6; level++) begin
      if (pos_y[level]) column = column >> (SampleW << level);
    end
    for (int level = 2; level < 5; level++) begin
      if (pos_x[level]) above_row = above_row >> (SampleW << level);
    end
    for (int t = 0; t < SideMax; t++) begin
      ref_left[t]  = (pos_x == '0) ? column[t] : left_raw[t];
      ref_above[t] = above_row[32+t];
    end
    if (pos_x != '0) ref_corner = above_row[31];
    else if (pos_y != '0) ref_corner = right_column[pos_y-6'd1];
    else ref_corner = saved_corner;

    refs_raw[CrefCorner] = ref_corner;
    for (int t = 0; t < SideMax; t++) begin
      refs_raw[CrefCorner-1-t] = ref_left[t];
      refs_raw[CrefCorner+1+t] = ref_above[t];
    end
  end

  // References of the four PUs of a group, cut from the group's 8x8 references
  // and its inner column and row, centred on their corner. Samples of units
  // that are never available (below-left of the second and fourth PU,
  // above-right of the fourth) are filled with any nearby sample, because
  // substitution replaces them.
  localparam int unsigned SmallRefs = 17;
  localparam int unsigned SmallCorner = 8;

  typedef logic [SmallRefs-1:0][SampleW-1:0] small_refs_t;

  small_refs_t [3:0] group_refs;

  always_comb begin
    sample_t [3:0][7:0] left;
    sample_t [3:0][7:0] above;
    sample_t [3:0] corner;
    for (int k = 0; k < 8; k++) begin
      left[0][k]  = ref_left[k];
      above[0][k] = ref_above[k];
      left[1][k]  = inner_column[k];
      above[1][k] = ref_above[4+k];
      left[2][k]  = ref_left[4+k];
      above[2][k] = inner_row[k];
      left[3][k]  = inner_column[(k<4)?4+k : 7];
      above[3][k] = inner_row[(k<4)?4+k : 7];
    end
    corner = {inner_row[3], ref_left[3], ref_above[3], ref_corner};
    for (int j = 0; j < 4; j++) begin
      for (int k = 0; k < 8; k++) begin
        group_refs[j][SmallCorner-1-k] = left[j][k];
        group_refs[j][SmallCorner+1+k] = above[j][k];
      end
      group_refs[j][SmallCorner] = corner[j];
    end
  end

  // Group emission: one PU of the held group into the preparation at a time
  logic capture;
  logic group_capture;
  logic emit_capture;
  logic emitting;
  logic [1:0] emit_index;
  block_t group_blk;
  logic [1:0] group_third;
  small_refs_t [3:0] group_held;
  block_t emit_blk;
  logic [RefUnits-1:0] emit_avail;

  always_comb begin
    emit_blk = group_blk;
    emit_blk.pu_k = group_blk.pu_k | PuKW'(emit_index);
    emit_blk.x4 = group_blk.x4 | 4'(emit_index[0]);
    emit_blk.y4 = group_blk.y4 | 4'(emit_index[1]);
  end

  tpz_rmd_avail u_emit_avail (
      .x4       (emit_blk.x4),
      .y4       (emit_blk.y4),
      .log2_size(3'd2),
      .ctu_x    (ctu_x),
      .ctu_y    (ctu_y),
      .width    (width),
      .height   (height),
      .avail    (emit_avail)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitting   <= 1'b0;
      emit_index <= '0;
    end else if (start) begin
      emitting <= 1'b0;
    end else if (group_capture) begin
      emitting   <= 1'b1;
      emit_index <= '0;
    end else if (emit_capture) begin
      emit_index <= emit_index + 2'd1;
      if (emit_index == 2'd3) emitting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (group_capture) begin
      group_blk   <= blk;
      group_third <= third;
      group_held  <= group_refs;
    end
  end

  // Load into the preparation
  assign capture = state == RCapture && !group && prep_idle && !emitting;
  assign group_capture = state == RCapture && group && !emitting && prep_idle;
  assign emit_capture = emitting && prep_idle;
  assign load = capture || emit_capture;
  assign load_block = emit_capture ? emit_blk : blk;
  assign load_third = emit_capture ? group_third : third;
  assign load_avail = emit_capture ? emit_avail : avail;

  always_comb begin
    load_refs = refs_raw;
    if (emit_capture) begin
      load_refs = '0;
      load_refs[CrefCorner-SmallCorner+:SmallRefs] = group_held[emit_index];
    end
  end

  // Read sequencing

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RIdle;
      step <= '0;
      phase <= 1'b0;
      third <= '0;
      above_done <= '0;
    end else if (start) begin
      state <= RIdle;
      third <= '0;
    end else begin
      case (state)
        RIdle: begin
          step <= '0;
          phase <= 1'b0;
          above_done <= '0;
          if (block_valid) state <= block_in.finish ? RLine : RAbove;
        end
        RAbove: begin
          above_done[above_index] <= 1'b1;
          if (above_last) state <= RRows;
        end
        RRows: begin
          if (do_orig && need_left) phase <= 1'b1;
          else begin
            phase <= 1'b0;
            if (step + 7'd1 >= row_end) state <= RDrain;
            else step <= step + 7'd1;
          end
        end
        RDrain: state <= RCapture;
        RCapture: begin
          if (capture || group_capture) begin
            third <= (third == 2'd2) ? 2'd0 : third + 2'd1;
            state <= RIdle;
          end
        end
        RLine: begin
          if (step == 7'd65) state <= RLineDrain;
          else step <= step + 7'd1;
        end
        RLineDrain: state <= RCapture;
        default: state <= RIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == RIdle && block_valid) blk <= block_in;
  end

  assign block_ready = state == RIdle && !start;

endmodule
