// Reference and original gather of the rough search
//
// For each block from the walk we read the above row (from our own above line
// in the top CTU row), the original rows and the left column, and pack the
// rows into a third of the original buffer as 32-sample beats. The captured
// references then go through substitution, the smoothed copy and the DC value
// into a context that waits for the scoring side, while the reads of the next
// block go on. After the last block of a CTU we save its right column and
// bottom row for the next CTUs.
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
    input logic                bit_depth_10,
    input logic                strong_smooth,

    input  logic   block_valid,
    output logic   block_ready,
    input  block_t block_in,

    tpz_src_rd_if.reader src_rd,

    output logic                orig_wr_en,
    output logic [   BeatW+1:0] orig_wr_addr,
    output logic [SrcWordW-1:0] orig_wr_data,

    output logic ctx_valid,
    input  logic ctx_take,
    output ctx_t ctx
);

  localparam int unsigned LineWords = MaxWidth / SrcWordSamples;
  localparam int unsigned LineAddrW = $clog2(LineWords);
  localparam int unsigned WindowSamples = 3 * SrcWordSamples;
  localparam int unsigned SideMax = 2 * SrcWordSamples;
  localparam int unsigned PartW = SampleW + 3;
  localparam int unsigned DcSumW = SampleW + 7;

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
    PIdle,
    PSubst,
    PFilter,
    PDc,
    PReady
  } prep_state_e;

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
  prep_state_e prep;
  block_t blk;
  block_t prep_blk;
  logic [1:0] third;
  logic [1:0] prep_third;
  logic [6:0] step;
  logic phase;
  logic [2:0] above_done;

  // Block geometry
  logic [5:0] pos_x;
  logic [5:0] pos_y;
  logic [6:0] side;
  logic [6:0] left_rows;
  logic [6:0] row_end;
  logic [MaxRefs-1:0] avail;

  assign pos_x = {blk.x4, 2'b00};
  assign pos_y = {blk.y4, 2'b00};
  assign side  = 7'(1 << blk.log2_size);

  tpz_rmd_avail u_avail (
      .x4       (blk.x4),
      .y4       (blk.y4),
      .log2_size(blk.log2_size),
      .ctu_x    (ctu_x),
      .ctu_y    (ctu_y),
      .width    (width),
      .height   (height),
      .avail    (avail)
  );

  // Available left rows form a prefix of the column, so we read only those
  always_comb begin
    left_rows = '0;
    if (pos_x != '0) begin
      for (int i = 0; i < SideMax; i++) begin
        if (i < (2 * int'(side)) && avail[2*int'(side)-1-i]) left_rows = left_rows + 7'd1;
      end
    end
    row_end = (left_rows > side) ? left_rows : side;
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

  // Original rows packed into beats
  logic [9:0] lane_base;
  logic beat_full;
  sample_t [SrcWordSamples-1:0] stage_next;

  always_comb begin
    lane_base  = 10'(resp_step) << blk.log2_size;
    beat_full  = (lane_base[4:0] + 5'(side) == 5'd0) || resp_step == side - 7'd1;
    stage_next = stage;
    for (int c = 0; c < SrcWordSamples; c++) begin
      if (c < int'(side)) stage_next[5'(lane_base)+5'(c)] = src_samples[5'(pos_x)+5'(c)];
    end
  end

  assign orig_wr_en   = resp == RdOrig && beat_full;
  assign orig_wr_addr = {third, lane_base[9:5]};
  assign orig_wr_data = stage_next;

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

  // Reference assembly in scan order
  logic [MaxRefs-1:0][SampleW-1:0] refs_raw;

  always_comb begin
    sample_t [SideMax-1:0] ref_left;
    sample_t [SideMax-1:0] ref_above;
    sample_t ref_corner;
    for (int t = 0; t < SideMax; t++) begin
      ref_left[t]  = (pos_x == '0) ? right_column[6'(pos_y)+6'(t)] : left_raw[t];
      ref_above[t] = window[7'(pos_x[4:0])+7'd32+7'(t)];
    end
    if (pos_x != '0) ref_corner = window[7'(pos_x[4:0])+7'd31];
    else if (pos_y != '0) ref_corner = right_column[pos_y-6'd1];
    else ref_corner = saved_corner;

    refs_raw = '0;
    for (int size = 2; size <= 5; size++) begin
      if (blk.log2_size == 3'(size)) begin
        for (int k = 0; k < (2 << size); k++) begin
          refs_raw[(2<<size)-1-k] = ref_left[k];
          refs_raw[(2<<size)+1+k] = ref_above[k];
        end
        refs_raw[2<<size] = ref_corner;
      end
    end
  end

  logic capture;
  logic [MaxRefs-1:0][SampleW-1:0] refs_held;
  logic [MaxRefs-1:0] avail_held;
  logic [MaxRefs-1:0][SampleW-1:0] refs_subst;

  always_ff @(posedge clk) begin
    if (capture) begin
      refs_held  <= refs_raw;
      avail_held <= avail;
    end
  end

  tpz_ref_subst u_subst (
      .refs_in     (refs_held),
      .avail_in    (avail_held),
      .log2_size   (prep_blk.log2_size),
      .bit_depth_10(bit_depth_10),
      .refs_out    (refs_subst)
  );

  // Substituted references, centred on the corner
  cref_t plain;

  always_ff @(posedge clk) begin
    if (prep == PSubst) begin
      plain <= '0;
      for (int size = 2; size <= 5; size++) begin
        if (prep_blk.log2_size == 3'(size)) begin
          for (int i = 0; i <= (4 << size); i++) plain[CrefCorner-(2<<size)+i] <= refs_subst[i];
        end
      end
    end
  end

  // Smoothed copy: strong bilinear for 32x32 when both sides are flat, else [1 2 1]
  localparam int unsigned FlatW = SampleW + 3;

  cref_t smooth_next;
  logic strong_use;
  logic [6:0] prep_side;

  assign prep_side = 7'(1 << prep_blk.log2_size);

  always_comb begin
    logic signed [FlatW-1:0] flat_top;
    logic signed [FlatW-1:0] flat_left;
    logic signed [FlatW-1:0] limit;
    limit = bit_depth_10 ? FlatW'(32) : FlatW'(8);
    flat_top = FlatW'(plain[CrefCorner]) + FlatW'(plain[CrefCorner+64])
        - FlatW'({plain[CrefCorner+32], 1'b0});
    flat_left = FlatW'(plain[CrefCorner]) + FlatW'(plain[CrefCorner-64])
        - FlatW'({plain[CrefCorner-32], 1'b0});
    if (flat_top < 0) flat_top = -flat_top;
    if (flat_left < 0) flat_left = -flat_left;
    strong_use = strong_smooth && prep_blk.log2_size == 3'd5 && flat_top < limit
        && flat_left < limit;

    smooth_next = plain;
    for (int i = 1; i < CrefCount - 1; i++) begin
      if (i > CrefCorner - (2 * int'(prep_side)) && i < CrefCorner + (2 * int'(prep_side))) begin
        smooth_next[i] = sample_t'((12'(plain[i-1]) + 12'({plain[i], 1'b0}) + 12'(plain[i+1])
                                    + 12'd2) >> 2);
      end
    end
    if (strong_use) begin
      for (int k = 0; k < 63; k++) begin
        smooth_next[CrefCorner-1-k] = sample_t'((17'((63 - k) * plain[CrefCorner])
            + 17'((k + 1) * plain[0]) + 17'd32) >> 6);
        smooth_next[CrefCorner+1+k] = sample_t'((17'((63 - k) * plain[CrefCorner])
            + 17'((k + 1) * plain[CrefCount-1]) + 17'd32) >> 6);
      end
    end
  end

  // DC value from the plain references, partial sums of eight first
  cref_t smooth;
  logic [7:0][PartW-1:0] dc_part;
  sample_t dc_value;

  always_ff @(posedge clk) begin
    if (prep == PFilter) begin
      smooth <= smooth_next;
      for (int g = 0; g < 4; g++) begin
        logic [PartW-1:0] top_sum;
        logic [PartW-1:0] left_sum;
        top_sum  = '0;
        left_sum = '0;
        for (int k = 0; k < 8; k++) begin
          if (g * 8 + k < int'(prep_side)) begin
            top_sum  = top_sum + PartW'(plain[CrefCorner+1+g*8+k]);
            left_sum = left_sum + PartW'(plain[CrefCorner-1-g*8-k]);
          end
        end
        dc_part[g]   <= top_sum;
        dc_part[g+4] <= left_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prep == PDc) begin
      logic [DcSumW-1:0] total;
      total = DcSumW'(prep_side);
      for (int g = 0; g < 8; g++) total = total + DcSumW'(dc_part[g]);
      dc_value <= sample_t'(total >> (prep_blk.log2_size + 3'd1));
    end
  end

  // Read sequencing
  assign capture = state == RCapture && prep == PIdle;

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
          if (capture) begin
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

  // Preparation sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) prep <= PIdle;
    else if (start) prep <= PIdle;
    else begin
      case (prep)
        PIdle: if (capture) prep <= blk.finish ? PReady : PSubst;
        PSubst: prep <= PFilter;
        PFilter: prep <= PDc;
        PDc: prep <= PReady;
        PReady: if (ctx_take) prep <= PIdle;
        default: prep <= PIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      prep_blk   <= blk;
      prep_third <= third;
    end
  end

  assign block_ready = state == RIdle && !start;
  assign ctx_valid = prep == PReady;
  assign ctx.block = prep_blk;
  assign ctx.third = prep_third;
  assign ctx.plain = plain;
  assign ctx.smooth = smooth;
  assign ctx.dc = dc_value;

endmodule
