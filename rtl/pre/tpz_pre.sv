// Texture analysis of the downsampled CTU: depth ranges, TU limits and seed modes
//
// We read both downsampled chroma arrays first and mark the 8x8 units whose
// chroma range is large, then run the Roberts-cross operator over the
// downsampled luma, four positions a beat. The magnitudes build the texture of
// every 4x4 block and the direction bins build a histogram per quadrant. A
// short decision phase merges units bottom-up into per-region depth ranges,
// and a scan over the histograms picks the seed modes.
module tpz_pre
  import tpz_pkg::*;
#(
    parameter int unsigned GradThreshold4 = 128,
    parameter int unsigned GradThreshold8 = 512,
    parameter int unsigned GradThreshold16 = 2048,
    parameter int unsigned GradThreshold32 = 8192,
    parameter int unsigned GradThreshold64 = 32768,
    parameter int unsigned ChromaRangeThreshold = 16,
    parameter int unsigned SeedMinWeight = 256,
    parameter int unsigned SeedDominanceShift = 2
) (
    input logic clk,
    input logic rst_n,

    tpz_cfg_if.unit     cfg,
    tpz_desc_if.sink    ctu_in,
    tpz_ds_rd_if.reader ds_rd,
    tpz_ctu_if.source   ctu_out
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned MagW = SampleW + 2;
  localparam int unsigned BlockW = MagW + 2;
  localparam int unsigned Unit8W = BlockW + 2;
  localparam int unsigned Unit16W = Unit8W + 2;
  localparam int unsigned Unit32W = Unit16W + 2;
  localparam int unsigned Unit64W = Unit32W + 2;
  localparam int unsigned BinW = MagW + 8;
  localparam int unsigned TotalW = BinW + 2 + 6;
  localparam int unsigned ThresholdW = 24;
  localparam int unsigned NumBins = NumModes - 2;
  localparam int unsigned Side = 32;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StChroma,
    StLumaRead,
    StLumaWait,
    StLumaCalc,
    StDrain,
    StDecide,
    StSeed,
    StSeedPick,
    StDone
  } state_e;

  state_e state;
  ctu_desc_t desc;
  logic [WidthW-1:0] width;
  logic [HeightW-1:0] height;
  logic bit_depth_10;
  logic out_valid;
  pre_res_t result;

  // Thresholds at the CTU's bit depth
  function automatic logic [ThresholdW-1:0] scaled(input int unsigned value, input logic wide);
    return wide ? ThresholdW'(value << 2) : ThresholdW'(value);
  endfunction

  logic [ThresholdW-1:0] threshold4;
  logic [ThresholdW-1:0] threshold8;
  logic [ThresholdW-1:0] threshold16;
  logic [ThresholdW-1:0] threshold32;
  logic [ThresholdW-1:0] threshold64;
  logic [ThresholdW-1:0] chroma_threshold;
  logic [ThresholdW-1:0] seed_min;

  always_comb begin
    threshold4 = scaled(GradThreshold4, bit_depth_10);
    threshold8 = scaled(GradThreshold8, bit_depth_10);
    threshold16 = scaled(GradThreshold16, bit_depth_10);
    threshold32 = scaled(GradThreshold32, bit_depth_10);
    threshold64 = scaled(GradThreshold64, bit_depth_10);
    chroma_threshold = scaled(ChromaRangeThreshold, bit_depth_10);
    seed_min = scaled(SeedMinWeight, bit_depth_10);
  end

  // Companion reads
  logic [5:0] step;
  logic [5:0] row;
  logic rd_chroma;
  logic rd_luma;
  logic [4:0] rd_step;
  logic [DsWordW-1:0] rd_word;
  sample_t [DsWordSamples-1:0] rd_samples;

  always_comb begin
    ds_rd.en   = 1'b0;
    ds_rd.addr = '0;
    if (state == StChroma) begin
      ds_rd.en = 1'b1;
      ds_rd.addr = (step[1] ? DsAddrW'(DsCrBase) : DsAddrW'(DsCbBase)) + DsAddrW'({step[4:2], step[0]});
    end else if (state == StLumaRead) begin
      ds_rd.en   = 1'b1;
      ds_rd.addr = DsAddrW'({row[4:0], ~step[0]});
    end
  end

  assign ds_rd.slot = desc.slot;
  assign rd_word = ds_rd.rdata;
  assign rd_samples = rd_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_chroma <= 1'b0;
      rd_luma   <= 1'b0;
    end else begin
      rd_chroma <= state == StChroma;
      rd_luma   <= state == StLumaRead;
    end
  end

  always_ff @(posedge clk) rd_step <= step[4:0];

  // Chroma range per 8x8 unit
  sample_t [DsWordSamples-1:0] chroma_upper;
  logic [7:0][SampleW-1:0] range_cb;
  logic [7:0][7:0] chroma_sharp;

  always_ff @(posedge clk) begin
    if (rd_chroma && !rd_step[0]) chroma_upper <= rd_samples;
    if (rd_chroma && rd_step[0]) begin
      for (int p = 0; p < 8; p++) begin
        sample_t high;
        sample_t low;
        sample_t spread;
        high = chroma_upper[2*p];
        low  = chroma_upper[2*p];
        for (int k = 0; k < 3; k++) begin
          sample_t value;
          value = (k == 0) ? chroma_upper[2*p+1] : rd_samples[2*p+k-1];
          if (value > high) high = value;
          if (value < low) low = value;
        end
        spread = high - low;
        if (!rd_step[1]) range_cb[p] <= spread;
        else begin
          chroma_sharp[rd_step[4:2]][p] <= ThresholdW'(spread > range_cb[p] ? spread : range_cb[p])
              > chroma_threshold;
        end
      end
    end
  end

  // Luma rows: upper is the row being analysed, lower the one below it
  sample_t [Side-1:0] luma_upper;
  sample_t [Side-1:0] luma_lower;

  always_ff @(posedge clk) begin
    if (rd_luma) begin
      if (rd_step[0]) luma_lower[0+:DsWordSamples] <= rd_samples;
      else luma_lower[DsWordSamples+:DsWordSamples] <= rd_samples;
    end
    if ((state == StLumaCalc && step[2:0] == 3'd7) || (state == StLumaRead && row == 6'd1 && !step[0])) begin
      luma_upper <= luma_lower;
    end
  end

  // Gradient beats
  logic calc_valid;
  sample_t [Lanes:0] calc_top;
  sample_t [Lanes:0] calc_bottom;
  logic [4:0] calc_row;
  logic [2:0] calc_group;

  always_comb begin
    calc_valid = state == StLumaCalc;
    calc_row   = 5'(row - 6'd1);
    calc_group = step[2:0];
    for (int l = 0; l <= Lanes; l++) begin
      int unsigned column;
      column = (32'(calc_group) * Lanes + l > Side - 1) ? Side - 1 : 32'(calc_group) * Lanes + l;
      calc_top[l] = luma_upper[column];
      calc_bottom[l] = (row == 6'd32) ? luma_upper[column] : luma_lower[column];
    end
  end

  logic grad_valid;
  logic [Lanes-1:0][MagW-1:0] grad_magnitude;
  mode_t [Lanes-1:0] grad_mode;

  tpz_pre_grad u_grad (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (calc_valid),
      .in_top       (calc_top),
      .in_bottom    (calc_bottom),
      .out_valid    (grad_valid),
      .out_magnitude(grad_magnitude),
      .out_mode     (grad_mode)
  );

  // Position of each gradient beat, delayed with the gradient pipeline
  localparam int unsigned GradLatency = 3;
  logic [GradLatency-1:0][4:0] pos_row;
  logic [GradLatency-1:0][2:0] pos_group;

  always_ff @(posedge clk) begin
    pos_row   <= {pos_row[GradLatency-2:0], calc_row};
    pos_group <= {pos_group[GradLatency-2:0], calc_group};
  end

  logic [4:0] grad_row;
  logic [2:0] grad_group;
  logic [1:0] grad_quadrant;

  assign grad_row = pos_row[GradLatency-1];
  assign grad_group = pos_group[GradLatency-1];
  assign grad_quadrant = {grad_row[4], grad_group[2]};

  // 4x4 block texture, finished on odd rows
  logic [15:0][BlockW-1:0] block_acc;
  logic [15:0][15:0] block_flat;
  logic [15:0][15:0] block_textured;
  logic [1:0][BlockW-1:0] pair;
  logic pair_valid;
  logic [2:0] pair_unit_x;
  logic [2:0] pair_unit_y;
  logic [7:0][7:0][Unit8W-1:0] unit8;

  always_ff @(posedge clk) begin
    if (!rst_n) pair_valid <= 1'b0;
    else pair_valid <= grad_valid && grad_row[0];
  end

  always_ff @(posedge clk) begin
    if (grad_valid) begin
      for (int h = 0; h < 2; h++) begin
        logic [BlockW-1:0] sum;
        logic [3:0] bx;
        bx = {grad_group, 1'(h)};
        sum = (grad_row[0] ? block_acc[bx] : '0) + BlockW'(grad_magnitude[2*h])
            + BlockW'(grad_magnitude[2*h+1]);
        block_acc[bx] <= sum;
        if (grad_row[0]) begin
          block_textured[grad_row[4:1]][bx] <= ThresholdW'(sum) >= threshold4;
          pair[h] <= sum;
        end
      end
      pair_unit_x <= grad_group;
      pair_unit_y <= grad_row[4:2];
    end
  end

  always_comb begin
    block_flat = ~block_textured;
  end

  always_ff @(posedge clk) begin
    if (state == StSetup) unit8 <= '0;
    else if (pair_valid) begin
      unit8[pair_unit_y][pair_unit_x] <= unit8[pair_unit_y][pair_unit_x]
          + Unit8W'(pair[0]) + Unit8W'(pair[1]);
    end
  end

  // Direction histograms per quadrant
  logic [3:0][NumBins-1:0][BinW-1:0] histogram;

  always_ff @(posedge clk) begin
    if (state == StSetup) histogram <= '0;
    else if (grad_valid) begin
      for (int b = 0; b < NumBins; b++) begin
        logic [BinW-1:0] increment;
        increment = '0;
        for (int l = 0; l < Lanes; l++) begin
          if (grad_mode[l] == ModeW'(b + 2)) increment = increment + BinW'(grad_magnitude[l]);
        end
        histogram[grad_quadrant][b] <= histogram[grad_quadrant][b] + increment;
      end
    end
  end

  // Bottom-up merge
  logic [7:0][7:0] merge8;
  logic [3:0][3:0] merge16;
  logic [1:0][1:0] merge32;
  logic merge64;
  logic [3:0][3:0][Unit16W-1:0] unit16;
  logic [1:0][1:0][Unit32W-1:0] unit32;
  logic [Unit64W-1:0] unit64;
  logic [3:0][3:0] close16;
  logic [1:0][1:0] close32;
  logic close64;
  logic [7:0][7:0] close8;

  always_ff @(posedge clk) begin
    if (state == StDecide && step == 6'd0) begin
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          merge8[y][x] <= &{block_flat[2*y][2*x+:2], block_flat[2*y+1][2*x+:2]}
              && ThresholdW'(unit8[y][x]) < threshold8 && !chroma_sharp[y][x];
          close8[y][x] <= ThresholdW'({unit8[y][x], 1'b0}) >= threshold8;
        end
      end
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          unit16[y][x] <= (Unit16W'(unit8[2*y][2*x]) + Unit16W'(unit8[2*y][2*x+1]))
              + (Unit16W'(unit8[2*y+1][2*x]) + Unit16W'(unit8[2*y+1][2*x+1]));
        end
      end
    end
    if (state == StDecide && step == 6'd1) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          merge16[y][x] <= &{merge8[2*y][2*x+:2], merge8[2*y+1][2*x+:2]}
              && ThresholdW'(unit16[y][x]) < threshold16;
          close16[y][x] <= ThresholdW'({unit16[y][x], 1'b0}) >= threshold16;
        end
      end
      for (int y = 0; y < 2; y++) begin
        for (int x = 0; x < 2; x++) begin
          unit32[y][x] <= (Unit32W'(unit16[2*y][2*x]) + Unit32W'(unit16[2*y][2*x+1]))
              + (Unit32W'(unit16[2*y+1][2*x]) + Unit32W'(unit16[2*y+1][2*x+1]));
        end
      end
    end
    if (state == StDecide && step == 6'd2) begin
      for (int y = 0; y < 2; y++) begin
        for (int x = 0; x < 2; x++) begin
          merge32[y][x] <= &{merge16[2*y][2*x+:2], merge16[2*y+1][2*x+:2]}
              && ThresholdW'(unit32[y][x]) < threshold32;
          close32[y][x] <= ThresholdW'({unit32[y][x], 1'b0}) >= threshold32;
        end
      end
      unit64 <= (Unit64W'(unit32[0][0]) + Unit64W'(unit32[0][1]))
          + (Unit64W'(unit32[1][0]) + Unit64W'(unit32[1][1]));
    end
    if (state == StDecide && step == 6'd3) begin
      merge64 <= &merge32 && ThresholdW'(unit64) < threshold64;
      close64 <= ThresholdW'({unit64, 1'b0}) >= threshold64;
    end
  end

  // Region ranges, edge clamp and TU limits
  always_ff @(posedge clk) begin
    if (state == StDecide && step == 6'd4) begin
      for (int r = 0; r < 16; r++) begin
        logic [1:0] rx;
        logic [1:0] ry;
        logic [2:0] low;
        logic two;
        logic [2:0] high;
        logic [2:0] fit;
        logic [2:0] merged;
        logic [4:0] textured;
        logic empty;
        rx = {r[2], r[0]};
        ry = {r[3], r[1]};

        merged = 3'(merge8[2*ry][2*rx]) + 3'(merge8[2*ry][2*rx+1]) + 3'(merge8[2*ry+1][2*rx])
            + 3'(merge8[2*ry+1][2*rx+1]);
        if (merge64) begin
          low = 3'd0;
          two = close64;
        end else if (merge32[ry[1]][rx[1]]) begin
          low = 3'd1;
          two = close32[ry[1]][rx[1]];
        end else if (merge16[ry][rx]) begin
          low = 3'd2;
          two = close16[ry][rx];
        end else if (merged == 3'd4) begin
          low = 3'd3;
          two = |{close8[2*ry][2*rx+:2], close8[2*ry+1][2*rx+:2]};
        end else if (merged != '0) begin
          low = 3'd3;
          two = 1'b1;
        end else begin
          low = 3'd4;
          two = 1'b0;
        end

        fit = 3'd3;
        for (int d = 2; d >= 0; d--) begin
          logic [ WidthW-1:0] cu_right;
          logic [HeightW-1:0] cu_bottom;
          cu_right = WidthW'({desc.ctu_x, 6'd0}) + WidthW'((32'(rx) * 16) & ~((64 >> d) - 1)) + WidthW'(64 >> d);
          cu_bottom = HeightW'({desc.ctu_y, 6'd0}) + HeightW'((32'(ry) * 16) & ~((64 >> d) - 1))
              + HeightW'(64 >> d);
          if (cu_right <= width && cu_bottom <= height) fit = 3'(d);
        end
        high = low + 3'(two);
        if (low < fit) low = fit;
        if (high < fit) high = fit;

        empty = (WidthW'({desc.ctu_x, 6'd0}) + WidthW'({rx, 4'd0})) >= width
            || (HeightW'({desc.ctu_y, 6'd0}) + HeightW'({ry, 4'd0})) >= height;

        textured = '0;
        for (int b = 0; b < 16; b++) textured = textured + 5'(block_textured[4*ry+b/4][4*rx+b%4]);

        result.region_empty[r] <= empty;
        result.depth_min[r] <= empty ? 3'd0 : low;
        result.depth_two[r] <= !empty && high != low;
        if (empty || textured == '0) result.tu_depth_max[r] <= 2'd0;
        else if (textured <= 5'd8) result.tu_depth_max[r] <= 2'd1;
        else result.tu_depth_max[r] <= 2'd2;
      end
    end
  end

  // Seed scan over the bins, the CTU histogram being the sum of the quadrants
  logic [4:0][BinW+1:0] best_weight;
  logic [4:0][BinW+1:0] second_weight;
  mode_t [4:0] best;
  mode_t [4:0] second;
  logic [4:0][TotalW-1:0] total;
  logic [5:0] bin;

  assign bin = step;

  always_ff @(posedge clk) begin
    if (state == StDecide) begin
      best_weight <= '0;
      second_weight <= '0;
      best <= {5{ModePlanar}};
      second <= {5{ModePlanar}};
      total <= '0;
    end else if (state == StSeed) begin
      for (int h = 0; h < 5; h++) begin
        logic [BinW+1:0] weight;
        if (h == 0) begin
          weight = ((BinW + 2)'(histogram[0][bin]) + (BinW + 2)'(histogram[1][bin]))
              + ((BinW + 2)'(histogram[2][bin]) + (BinW + 2)'(histogram[3][bin]));
        end else weight = (BinW + 2)'(histogram[h-1][bin]);
        if (weight > best_weight[h]) begin
          best_weight[h] <= weight;
          best[h] <= ModeW'(bin) + 6'd2;
          second_weight[h] <= best_weight[h];
          second[h] <= best[h];
        end else if (weight > second_weight[h]) begin
          second_weight[h] <= weight;
          second[h] <= ModeW'(bin) + 6'd2;
        end
        total[h] <= total[h] + TotalW'(weight);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == StSeedPick) begin
      for (int h = 0; h < 5; h++) begin
        logic [TotalW-1:0] floor_weight;
        logic enough;
        logic best_leads;
        logic second_leads;
        floor_weight = (h == 0) ? TotalW'({seed_min, 2'b00}) : TotalW'(seed_min);
        enough = total[h] >= floor_weight;
        best_leads = enough && (TotalW'(best_weight[h]) << SeedDominanceShift) > total[h];
        second_leads = enough && (TotalW'(second_weight[h]) << SeedDominanceShift) > total[h];
        if (!best_leads) begin
          result.seed[h][0] <= ModePlanar;
          result.seed[h][1] <= ModeDc;
        end else begin
          result.seed[h][0] <= best[h];
          result.seed[h][1] <= second_leads ? second[h] : ModePlanar;
        end
      end
    end
  end

  // CTU sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      step <= '0;
      row <= '0;
      out_valid <= 1'b0;
    end else begin
      case (state)
        StIdle:  if (ctu_in.valid && !out_valid) state <= StSetup;
        StSetup: begin
          step  <= '0;
          state <= StChroma;
        end
        StChroma: begin
          if (step == 6'd31) begin
            step  <= '0;
            row   <= '0;
            state <= StLumaRead;
          end else step <= step + 6'd1;
        end
        StLumaRead: begin
          if (step[0]) begin
            step  <= '0;
            state <= StLumaWait;
          end else step <= step + 6'd1;
        end
        StLumaWait: begin
          if (row == '0) begin
            row   <= 6'd1;
            state <= StLumaRead;
          end else state <= StLumaCalc;
        end
        StLumaCalc: begin
          if (step[2:0] == 3'd7) begin
            step <= '0;
            row  <= row + 6'd1;
            if (row == 6'd32) state <= StDrain;
            else if (row == 6'd31) state <= StLumaCalc;
            else state <= StLumaRead;
          end else step <= step + 6'd1;
        end
        StDrain: begin
          if (step == 6'd5) begin
            step  <= '0;
            state <= StDecide;
          end else step <= step + 6'd1;
        end
        StDecide: begin
          if (step == 6'd4) begin
            step  <= '0;
            state <= StSeed;
          end else step <= step + 6'd1;
        end
        StSeed: begin
          if (step == 6'(NumBins - 1)) begin
            step  <= '0;
            state <= StSeedPick;
          end else step <= step + 6'd1;
        end
        StSeedPick: begin
          out_valid <= 1'b1;
          state <= StDone;
        end
        StDone: begin
          if (ctu_out.ready) begin
            out_valid <= 1'b0;
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == StIdle && ctu_in.valid && !out_valid) desc <= ctu_in.desc;
    if (state == StSetup) begin
      width <= cfg.ring[desc.tag].width;
      height <= cfg.ring[desc.tag].height;
      bit_depth_10 <= cfg.ring[desc.tag].bit_depth_10;
    end
  end

  assign ctu_in.ready = state == StIdle && !out_valid;
  assign ctu_out.valid = out_valid;
  assign ctu_out.desc = desc;
  assign ctu_out.pre = result;
  assign ctu_out.cand_half = 1'b0;

endmodule
