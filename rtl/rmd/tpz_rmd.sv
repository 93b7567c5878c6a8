// Rough mode decision on original samples, one CTU ahead of the encoder
//
// For each PU we gather open-loop references from the source slot, our own
// above line of original luma and the right column of the previous CTU, then
// stream the PU's original rows through the predictor and the SATD. The cost
// with its mode rate goes into a sorted list, and the list head is written to
// the free half of the candidate store, which is handed to tpz_tree with the
// CTU. The next PU's references are gathered while the current PU drains.
module tpz_rmd
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tpz_cfg_if.unit      cfg,
    tpz_ctu_if.sink      ctu_in,
    tpz_src_rd_if.reader src_rd,
    tpz_ctu_if.source    ctu_out,
    tpz_cand_rd_if.store cand_rd
);

  localparam int unsigned SatdW = 24;
  localparam int unsigned JrmdW = SatdW + 2;
  localparam int unsigned LambdaW = LambdaRmdW + 2;
  localparam int unsigned ModeRateW = CostW + 1;
  localparam int unsigned ProductW = LambdaW + ModeRateW;
  localparam int unsigned RateTermW = ProductW - 12;
  localparam int unsigned LineWords = MaxWidth / SrcWordSamples;
  localparam int unsigned LineAddrW = $clog2(LineWords);
  localparam int unsigned WindowSamples = 4 * SrcWordSamples;
  localparam int unsigned SideMax = 2 * SrcWordSamples;
  localparam int unsigned CountW = $clog2(MaxRmdCands + 1);
  localparam logic [PuIdxW-1:0] Depth2Base = 9'd5;

  typedef enum logic [3:0] {
    StIdle,
    StSetupRing,
    StSetupTables,
    StPuSelect,
    StGatherAbove,
    StGatherLeft,
    StPrep,
    StPrepWait,
    StOrig,
    StDrain,
    StLine,
    StLineWait,
    StDone
  } state_e;

  typedef enum logic [2:0] {
    RdNone,
    RdAboveSlot,
    RdAboveLine,
    RdLeft,
    RdOrig,
    RdCorner,
    RdColumn,
    RdBottom
  } read_kind_e;

  state_e state;

  // CTU context
  ctu_desc_t desc;
  pre_res_t pre;
  logic [WidthW-1:0] width;
  logic [HeightW-1:0] height;
  logic bit_depth_10;
  logic bank;
  logic [LambdaW-1:0] lambda;
  cost_t cost_prev1;
  cost_t cost_prev0;
  cost_t [2:0] cost_mpm;
  cost_t cost_rem;
  logic wr_half;
  logic [1:0] half_busy;
  logic out_valid;

  logic [WidthW-1:0] ctu_x0;
  logic [HeightW-1:0] ctu_y0;

  assign ctu_x0 = WidthW'({desc.ctu_x, 6'd0});
  assign ctu_y0 = HeightW'({desc.ctu_y, 6'd0});

  // PU walk: the 16x16 PUs in z-scan order
  logic [3:0] pu_k;
  logic [2:0] pu_log2;
  logic [3:0] pu_x4;
  logic [3:0] pu_y4;
  logic [5:0] pu_x;
  logic [5:0] pu_y;
  logic [6:0] pu_side;
  logic pu_inside;

  always_comb begin
    pu_log2 = 3'd4;
    pu_x4 = {pu_k[2], pu_k[0], 2'b00};
    pu_y4 = {pu_k[3], pu_k[1], 2'b00};
    pu_x = {pu_x4, 2'b00};
    pu_y = {pu_y4, 2'b00};
    pu_side = 7'(1 << pu_log2);
    pu_inside = (ctu_x0 + WidthW'(pu_x) + WidthW'(pu_side)) <= width
        && (ctu_y0 + HeightW'(pu_y) + HeightW'(pu_side)) <= height;
  end

  // Read sequencing
  logic [6:0] step;
  logic [6:0] above_reads;
  logic [6:0] left_reads;
  logic [6:0] row_count;
  logic [1:0] orig_in_flight;
  logic line_rd_en;
  logic [LineAddrW-1:0] line_rd_addr;
  logic line_wr_en;
  logic [LineAddrW-1:0] line_wr_addr;
  logic [SrcWordW-1:0] line_wr_data;
  logic [SrcWordW-1:0] line_rd_data;
  read_kind_e issue_kind;
  read_kind_e resp_kind;
  logic [6:0] resp_index;
  logic [4:0] resp_offset;
  logic resp_last;

  always_comb begin
    logic [6:0] rows_left;
    above_reads = (pu_y4 == '0) ? 7'd4 : 7'd2;
    rows_left   = 7'd64 - 7'(pu_y);
    if (pu_x4 == '0) left_reads = '0;
    else left_reads = ({pu_side, 1'b0} < {1'b0, rows_left}) ? 7'({pu_side, 1'b0}) : rows_left;
    row_count = pu_side;
  end

  always_comb begin
    logic [6:0] row;
    issue_kind = RdNone;
    src_rd.en = 1'b0;
    src_rd.addr = '0;
    line_rd_en = 1'b0;
    line_rd_addr = '0;
    row = '0;
    case (state)
      StGatherAbove: begin
        if (pu_y4 == '0) begin
          issue_kind   = RdAboveLine;
          line_rd_en   = 1'b1;
          line_rd_addr = LineAddrW'({desc.ctu_x, 1'b0}) + LineAddrW'(step);
        end else begin
          issue_kind = RdAboveSlot;
          src_rd.en = 1'b1;
          row = 7'(pu_y) - 7'd1;
          src_rd.addr = SrcAddrW'({row, 1'b0}) + SrcAddrW'(step);
        end
      end
      StGatherLeft: begin
        issue_kind = RdLeft;
        src_rd.en = 1'b1;
        row = 7'(pu_y) + step;
        src_rd.addr = SrcAddrW'({row, (pu_x - 6'd1) >= 6'd32});
      end
      StOrig: begin
        issue_kind = RdOrig;
        src_rd.en = 1'b1;
        row = 7'(pu_y) + step;
        src_rd.addr = SrcAddrW'({row, pu_x[5]});
      end
      StLine: begin
        if (step == '0) begin
          issue_kind   = RdCorner;
          line_rd_en   = 1'b1;
          line_rd_addr = LineAddrW'({desc.ctu_x, 1'b1});
        end else if (step <= 7'd64) begin
          issue_kind  = RdColumn;
          src_rd.en   = 1'b1;
          src_rd.addr = SrcAddrW'({step - 7'd1, 1'b1});
        end else begin
          issue_kind  = RdBottom;
          src_rd.en   = 1'b1;
          src_rd.addr = SrcAddrW'(2 * (CtuSize - 1));
        end
      end
      default: ;
    endcase
  end

  assign src_rd.slot = desc.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_kind <= RdNone;
      orig_in_flight <= '0;
    end else begin
      resp_kind <= issue_kind;
      orig_in_flight <= {orig_in_flight[0], issue_kind == RdOrig};
    end
  end

  always_ff @(posedge clk) begin
    resp_index  <= step;
    resp_offset <= pu_x[4:0];
    resp_last   <= step == row_count - 7'd1;
  end

  tpz_ram_1r1w #(
      .Depth(LineWords),
      .Width(SrcWordW)
  ) u_above_line (
      .clk    (clk),
      .wr_en  (line_wr_en),
      .wr_addr(line_wr_addr),
      .wr_data(line_wr_data),
      .rd_en  (line_rd_en),
      .rd_addr(line_rd_addr),
      .rd_data(line_rd_data)
  );

  // Read responses
  sample_t [SrcWordSamples-1:0] src_samples;
  sample_t [SrcWordSamples-1:0] line_samples;
  sample_t [WindowSamples-1:0] window;
  sample_t [SideMax-1:0] left_raw;
  sample_t [CtuSize-1:0] right_column;
  sample_t saved_corner;
  logic [4:0] left_select;

  assign src_samples  = src_rd.rdata;
  assign line_samples = line_rd_data;
  assign left_select  = 5'(pu_x - 6'd1);

  always_ff @(posedge clk) begin
    case (resp_kind)
      RdAboveSlot: window[resp_index[1:0]*SrcWordSamples+:SrcWordSamples] <= src_samples;
      RdAboveLine: window[resp_index[1:0]*SrcWordSamples+:SrcWordSamples] <= line_samples;
      RdLeft: left_raw[resp_index[5:0]] <= src_samples[left_select];
      RdCorner: saved_corner <= line_samples[SrcWordSamples-1];
      RdColumn: right_column[resp_index[5:0]-6'd1] <= src_samples[SrcWordSamples-1];
      default: ;
    endcase
  end

  // The bottom row goes into the above line only after the corner read
  always_comb begin
    line_wr_en   = 1'b0;
    line_wr_addr = LineAddrW'({desc.ctu_x, 1'b0});
    line_wr_data = src_rd.rdata;
    if (resp_kind == RdColumn && resp_index == 7'd64) begin
      line_wr_en   = 1'b1;
      line_wr_addr = LineAddrW'({desc.ctu_x, 1'b1});
    end else if (resp_kind == RdBottom) begin
      line_wr_en = 1'b1;
    end
  end

  // Reference assembly
  logic [MaxRefs-1:0] refs_avail;
  logic [MaxRefs-1:0][SampleW-1:0] refs_raw;
  sample_t [SideMax-1:0] ref_left;
  sample_t [SideMax-1:0] ref_above;
  sample_t ref_corner;

  tpz_rmd_avail u_avail (
      .x4       (pu_x4),
      .y4       (pu_y4),
      .log2_size(pu_log2),
      .ctu_x    (desc.ctu_x),
      .ctu_y    (desc.ctu_y),
      .width    (width),
      .height   (height),
      .avail    (refs_avail)
  );

  always_comb begin
    for (int r = 0; r < SideMax; r++) begin
      ref_left[r]  = (pu_x4 == '0) ? right_column[6'(pu_y)+6'(r)] : left_raw[r];
      ref_above[r] = window[7'(pu_x)+7'(r)];
    end
    if (pu_x4 != '0) ref_corner = window[pu_x-6'd1];
    else if (pu_y4 != '0) ref_corner = right_column[pu_y-6'd1];
    else ref_corner = saved_corner;

    refs_raw = '0;
    for (int size = 2; size <= 5; size++) begin
      if (pu_log2 == 3'(size)) begin
        for (int k = 0; k < (2 << size); k++) begin
          refs_raw[(2<<size)-1-k] = ref_left[k];
          refs_raw[(2<<size)+1+k] = ref_above[k];
        end
        refs_raw[2<<size] = ref_corner;
      end
    end
  end

  // Predictor and SATD
  logic prep_start;
  logic prep_busy;
  logic prep_done;
  logic res_valid;
  logic [4:0] res_index;
  logic res_last;
  logic signed [SrcWordSamples-1:0][SampleW:0] res_row;
  logic satd_valid;
  logic [SatdW-1:0] satd;
  logic [2:0] ctx_log2;

  assign prep_start = state == StPrep && resp_kind == RdNone && orig_in_flight == '0 && !prep_busy;

  tpz_rmd_pred u_pred (
      .clk              (clk),
      .rst_n            (rst_n),
      .prep_start       (prep_start),
      .prep_refs        (refs_raw),
      .prep_avail       (refs_avail),
      .prep_log2_size   (pu_log2),
      .prep_mode        (ModeDc),
      .prep_bit_depth_10(bit_depth_10),
      .prep_busy        (prep_busy),
      .prep_done        (prep_done),
      .row_valid        (resp_kind == RdOrig),
      .row_index        (resp_index[4:0]),
      .row_offset       (resp_offset),
      .row_last         (resp_last),
      .row_samples      (src_samples),
      .res_valid        (res_valid),
      .res_index        (res_index),
      .res_last         (res_last),
      .res_row          (res_row)
  );

  tpz_rmd_satd #(
      .SatdW(SatdW)
  ) u_satd (
      .clk       (clk),
      .rst_n     (rst_n),
      .res_valid (res_valid),
      .res_index (res_index),
      .res_last  (res_last),
      .res_row   (res_row),
      .log2_size (ctx_log2),
      .satd_valid(satd_valid),
      .satd      (satd)
  );

  // Mode rate from the rough MPMs of the left and above PUs
  mode_t [15:0] best_mode;
  mode_t [3:0] left_ctu_mode;
  mode_t cand_left;
  mode_t cand_above;
  logic [2:0][ModeW-1:0] mpm;
  logic [ModeRateW-1:0] rmode;

  function automatic logic [3:0] zscan16(input logic [1:0] px, input logic [1:0] py);
    return {py[1], px[1], py[0], px[0]};
  endfunction

  always_comb begin
    logic [1:0] px;
    logic [1:0] py;
    px = pu_x4[3:2];
    py = pu_y4[3:2];
    if (px != '0) cand_left = best_mode[zscan16(px-2'd1, py)];
    else if (desc.ctu_x != '0) cand_left = left_ctu_mode[py];
    else cand_left = ModeDc;
    cand_above = (py != '0) ? best_mode[zscan16(px, py-2'd1)] : ModeDc;
    mpm = mpm_list(cand_left, cand_above);
    if (mpm[0] == ModeDc) rmode = ModeRateW'(cost_prev1) + ModeRateW'(cost_mpm[0]);
    else if (mpm[1] == ModeDc) rmode = ModeRateW'(cost_prev1) + ModeRateW'(cost_mpm[1]);
    else if (mpm[2] == ModeDc) rmode = ModeRateW'(cost_prev1) + ModeRateW'(cost_mpm[2]);
    else rmode = ModeRateW'(cost_prev0) + ModeRateW'(cost_rem);
  end

  // Back-end context of the PU being scored
  logic ctx_busy;
  logic [3:0] ctx_k;
  logic [ModeRateW-1:0] ctx_rmode;
  logic [RateTermW-1:0] ctx_rate;
  logic write_pending;
  logic [JrmdW-1:0] jrmd;
  logic [CountW-1:0] sort_count;
  mode_t [MaxRmdCands-1:0] sort_modes;
  logic ctx_start;
  cand_t entry;

  logic prepared;

  // The previous PU must have left the back end before its context is replaced
  assign ctx_start = state == StPrepWait && (prep_done || prepared) && !ctx_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) prepared <= 1'b0;
    else if (ctx_start) prepared <= 1'b0;
    else if (prep_done) prepared <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (ctx_start) begin
      ctx_k <= pu_k;
      ctx_log2 <= pu_log2;
      ctx_rmode <= rmode;
    end
    ctx_rate <= RateTermW'((ProductW'(lambda) * ProductW'(ctx_rmode)) >> 12);
  end

  assign jrmd = JrmdW'(satd) + JrmdW'(ctx_rate);

  tpz_rmd_sort #(
      .JrmdW(JrmdW)
  ) u_sort (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctx_start),
      .insert     (satd_valid),
      .insert_cost(jrmd),
      .insert_mode(ModeDc),
      .count      (sort_count),
      .modes      (sort_modes)
  );

  always_comb begin
    entry.count = (sort_count > CountW'(MaxRdoCands)) ? 2'(MaxRdoCands) : 2'(sort_count);
    for (int j = 0; j < MaxRdoCands; j++) begin
      entry.mode[j] = (CountW'(j) < sort_count) ? sort_modes[j] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_busy <= 1'b0;
      write_pending <= 1'b0;
    end else begin
      write_pending <= satd_valid;
      if (ctx_start) ctx_busy <= 1'b1;
      else if (write_pending) ctx_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == StSetupRing) best_mode <= {16{ModeDc}};
    else if (write_pending) best_mode[ctx_k] <= sort_modes[0];
    if (state == StLine && step == '0) begin
      for (int row = 0; row < 4; row++) left_ctu_mode[row] <= best_mode[zscan16(2'd3, 2'(row))];
    end
  end

  tpz_rmd_cand_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (state == StSetupRing),
      .clear_half(wr_half),
      .wr_en     (write_pending),
      .wr_half   (wr_half),
      .wr_pu     (Depth2Base + PuIdxW'(ctx_k)),
      .wr_entry  (entry),
      .cand_rd   (cand_rd)
  );

  // CTU sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      step <= '0;
      pu_k <= '0;
      out_valid <= 1'b0;
      wr_half <= 1'b0;
      half_busy <= '0;
    end else begin
      if (cand_rd.release_valid) half_busy[cand_rd.half] <= 1'b0;

      case (state)
        StIdle: if (ctu_in.valid && !half_busy[wr_half]) state <= StSetupRing;
        StSetupRing: state <= StSetupTables;
        StSetupTables: begin
          pu_k  <= '0;
          state <= StPuSelect;
        end
        StPuSelect: begin
          step <= '0;
          if (pu_inside) state <= StGatherAbove;
          else if (pu_k == 4'd15) state <= StDrain;
          else pu_k <= pu_k + 4'd1;
        end
        StGatherAbove: begin
          if (step == above_reads - 7'd1) begin
            step  <= '0;
            state <= (left_reads == '0) ? StPrep : StGatherLeft;
          end else step <= step + 7'd1;
        end
        StGatherLeft: begin
          if (step == left_reads - 7'd1) begin
            step  <= '0;
            state <= StPrep;
          end else step <= step + 7'd1;
        end
        StPrep: if (prep_start) state <= StPrepWait;
        StPrepWait: if (ctx_start) state <= StOrig;
        StOrig: begin
          if (step == row_count - 7'd1) begin
            step <= '0;
            if (pu_k == 4'd15) state <= StDrain;
            else begin
              pu_k  <= pu_k + 4'd1;
              state <= StPuSelect;
            end
          end else step <= step + 7'd1;
        end
        StDrain: if (!ctx_busy && orig_in_flight == '0) state <= StLine;
        StLine: begin
          if (step == 7'd65) begin
            step  <= '0;
            state <= StLineWait;
          end else step <= step + 7'd1;
        end
        StLineWait: begin
          out_valid <= 1'b1;
          state <= StDone;
        end
        StDone: begin
          if (ctu_out.ready) begin
            out_valid <= 1'b0;
            half_busy[wr_half] <= 1'b1;
            wr_half <= ~wr_half;
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Configuration of the CTU, latched at its start
  always_ff @(posedge clk) begin
    if (state == StIdle && ctu_in.valid && !half_busy[wr_half]) begin
      desc <= ctu_in.desc;
      pre  <= ctu_in.pre;
    end
    if (state == StSetupRing) begin
      width <= cfg.ring[desc.tag].width;
      height <= cfg.ring[desc.tag].height;
      bit_depth_10 <= cfg.ring[desc.tag].bit_depth_10;
      bank <= cfg.ring[desc.tag].bank;
    end
    if (state == StSetupTables) begin
      lambda <= LambdaW'(cfg.tables[bank].lambda_rmd[desc.qp]) << (bit_depth_10 ? 2 : 0);
      cost_prev1 <= cfg.tables[bank].cost[CostPrevFlag1];
      cost_prev0 <= cfg.tables[bank].cost[CostPrevFlag0];
      cost_mpm[0] <= cfg.tables[bank].cost[CostMpmIdx0];
      cost_mpm[1] <= cfg.tables[bank].cost[CostMpmIdx1];
      cost_mpm[2] <= cfg.tables[bank].cost[CostMpmIdx2];
      cost_rem <= cfg.tables[bank].cost[CostRemMode];
    end
  end

  assign ctu_in.ready = state == StIdle && !half_busy[wr_half];
  assign ctu_out.valid = out_valid;
  assign ctu_out.desc = desc;
  assign ctu_out.pre = pre;
  assign ctu_out.cand_half = wr_half;

endmodule
