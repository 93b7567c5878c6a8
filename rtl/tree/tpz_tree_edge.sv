// Reconstructed edges of the CTU and reference assembly for lane jobs.
// Every 4x4 unit keeps its bottom row and right column in five maps, the final
// map and one per scratch slot (lane buffer). A job reads units outside its CU
// from the final map, units inside its CU from its chain's slot map, units
// inside a transform split trial from the trial slot and units off the CTU from
// the above line and the left CTU column. The sources are picked in the request
// cycle and the samples read in the next, against map writes registered on the
// way in, so the read sees the maps as they were in the request cycle.
module tpz_tree_edge
  import tpz_pkg::*;
#(
    localparam int unsigned ScratchSlots = 4,
    localparam int unsigned NumMaps = ScratchSlots + 1,
    localparam int unsigned MapW = $clog2(NumMaps),
    localparam int unsigned LineWords = MaxWidth / 16,
    localparam int unsigned ChromaLineWords = MaxWidth / 32
) (
    input logic clk,
    input logic rst_n,

    // CTU context
    input  logic             load_start_in,
    input  logic             store_start_in,
    output logic             busy,
    input  logic [CtuXW-1:0] ctu_x,
    input  logic             left_ctu,
    input  logic             above_ctu,
    input  logic [      5:0] luma_cols4,
    input  logic [      5:0] luma_rows4,
    input  logic [      5:0] chroma_cols4,
    input  logic [      5:0] chroma_rows4,

    // Reference request, refs and availability one cycle later (not registered)
    input  logic                             ref_valid,
    input  comp_e                            ref_comp,
    input  logic  [        3:0]              ref_x4,
    input  logic  [        3:0]              ref_y4,
    input  logic  [        2:0]              ref_log2,
    input  logic  [   MapW-1:0]              ref_src,
    input  logic  [        3:0]              ref_cu_x4,
    input  logic  [        3:0]              ref_cu_y4,
    input  logic  [        2:0]              ref_cu_log2,
    input  logic                             ref_trial,
    input  logic  [   MapW-1:0]              ref_trial_src,
    input  logic  [        3:0]              ref_trial_x4,
    input  logic  [        3:0]              ref_trial_y4,
    input  logic  [        2:0]              ref_trial_log2,
    output logic  [MaxRefs-1:0][SampleW-1:0] ref_samples,
    output logic  [MaxRefs-1:0]              ref_avail,

    // Edges of a finished block into a slot map
    input logic                          edge_valid_in,
    input logic  [MapW-1:0]              edge_map_in,
    input comp_e                         edge_comp_in,
    input logic  [     3:0]              edge_x4_in,
    input logic  [     3:0]              edge_y4_in,
    input logic  [     2:0]              edge_log2_in,
    input logic  [    31:0][SampleW-1:0] edge_bottom_in,
    input logic  [    31:0][SampleW-1:0] edge_right_in,

    // Region copy between maps, in units of the component
    input logic             copy_valid_in,
    input logic  [MapW-1:0] copy_from_in,
    input logic  [MapW-1:0] copy_to_in,
    input comp_e            copy_comp_in,
    input logic  [     3:0] copy_x4_in,
    input logic  [     3:0] copy_y4_in,
    input logic  [     2:0] copy_log2_in
);

  localparam int unsigned UnitSamples = 8;
  localparam int unsigned FinalMap = ScratchSlots;
  localparam int unsigned LumaAbove = 128;
  localparam int unsigned ChromaAbove = 64;
  localparam int unsigned WordSamples = 16;

  typedef logic [UnitSamples-1:0][SampleW-1:0] unit_t;

  // Unit fields: samples 0 to 3 the bottom row, 4 to 7 the right column
  unit_t [NumMaps-1:0][FsWords-1:0] map;

  function automatic logic [FsAddrW-1:0] unit_addr(input comp_e comp, input logic [3:0] ux,
                                                   input logic [3:0] uy);
    case (comp)
      CompCb:  return FsAddrW'(FsCbBase) + FsAddrW'({uy[2:0], ux[2:0]});
      CompCr:  return FsAddrW'(FsCrBase) + FsAddrW'({uy[2:0], ux[2:0]});
      default: return FsAddrW'({uy, ux});
    endcase
  endfunction

  function automatic logic in_region(input logic signed [5:0] ux, input logic signed [5:0] uy,
                                     input logic [3:0] rx, input logic [3:0] ry,
                                     input logic [2:0] rlog2);
    logic signed [5:0] span;
    span = 6'sd1 <<< (rlog2 - 3'd2);
    return ux >= $signed(
        {2'b00, rx}
    ) && ux < $signed(
        {2'b00, rx}
    ) + span && uy >= $signed(
        {2'b00, ry}
    ) && uy < $signed(
        {2'b00, ry}
    ) + span;
  endfunction

  function automatic logic [7:0] zscan(input logic [3:0] ux, input logic [3:0] uy);
    return {uy[3], ux[3], uy[2], ux[2], uy[1], ux[1], uy[0], ux[0]};
  endfunction

  // Registered writes and line starts
  logic load_start;
  logic store_start;
  logic edge_valid;
  logic [MapW-1:0] edge_map;
  comp_e edge_comp;
  logic [3:0] edge_x4;
  logic [3:0] edge_y4;
  logic [2:0] edge_log2;
  logic [31:0][SampleW-1:0] edge_bottom;
  logic [31:0][SampleW-1:0] edge_right;
  logic copy_valid;
  logic [MapW-1:0] copy_from;
  logic [MapW-1:0] copy_to;
  comp_e copy_comp;
  logic [3:0] copy_x4;
  logic [3:0] copy_y4;
  logic [2:0] copy_log2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_start  <= 1'b0;
      store_start <= 1'b0;
      edge_valid  <= 1'b0;
      copy_valid  <= 1'b0;
    end else begin
      load_start  <= load_start_in;
      store_start <= store_start_in;
      edge_valid  <= edge_valid_in;
      copy_valid  <= copy_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    edge_map    <= edge_map_in;
    edge_comp   <= edge_comp_in;
    edge_x4     <= edge_x4_in;
    edge_y4     <= edge_y4_in;
    edge_log2   <= edge_log2_in;
    edge_bottom <= edge_bottom_in;
    edge_right  <= edge_right_in;
    copy_from   <= copy_from_in;
    copy_to     <= copy_to_in;
    copy_comp   <= copy_comp_in;
    copy_x4     <= copy_x4_in;
    copy_y4     <= copy_y4_in;
    copy_log2   <= copy_log2_in;
  end

  // Off-CTU neighbours: above line segment, left CTU column, corners
  sample_t [LumaAbove-1:0] above_y;
  sample_t [1:0][ChromaAbove-1:0] above_c;
  sample_t [CtuSize-1:0] left_y;
  sample_t [1:0][CtuSize/2-1:0] left_c;
  sample_t [2:0] corner;
  sample_t [2:0] corner_next;

  // Line transfers
  typedef enum logic [1:0] {
    StIdle,
    StLoad,
    StStore
  } state_e;

  state_e state;
  logic [3:0] word_count;
  logic read_valid;
  logic [3:0] read_word;
  logic [WordSamples-1:0][SampleW-1:0] line_wdata_y;
  logic [1:0][WordSamples-1:0][SampleW-1:0] line_wdata_c;
  logic [WordSamples-1:0][SampleW-1:0] line_rdata_y;
  logic [1:0][WordSamples-1:0][SampleW-1:0] line_rdata_c;
  logic [7:0] line_addr_y;
  logic [6:0] line_addr_c;
  logic luma_word;
  logic chroma_word;

  assign busy = state != StIdle || read_valid || load_start || store_start;
  assign luma_word = state == StLoad || word_count < 4'd4;
  assign chroma_word = state == StLoad ? word_count < 4'd4 : word_count < 4'd2;
  assign line_addr_y = {ctu_x, 2'b00} + 8'(word_count);
  assign line_addr_c = {ctu_x, 1'b0} + 7'(word_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= StIdle;
      word_count <= '0;
      read_valid <= 1'b0;
      read_word  <= '0;
    end else begin
      read_valid <= state == StLoad;
      read_word  <= word_count;
      case (state)
        StIdle: begin
          word_count <= '0;
          if (load_start) state <= StLoad;
          else if (store_start) state <= StStore;
        end
        StLoad: begin
          word_count <= word_count + 4'd1;
          if (word_count == 4'd7) state <= StIdle;
        end
        StStore: begin
          word_count <= word_count + 4'd1;
          if (word_count == 4'd3) state <= StIdle;
        end
        default: state <= StIdle;
      endcase
    end
  end

  // The CTU's bottom row goes back to the line from the final map
  always_comb begin
    for (int k = 0; k < WordSamples; k++) begin
      logic [3:0] col;
      logic [3:0] ccol;
      col = {word_count[1:0], 2'(k / 4)};
      ccol = {1'b0, word_count[0], 2'(k / 4)};
      line_wdata_y[k] = map[FinalMap][unit_addr(CompY, col, 4'd15)][k%4];
      for (int c = 0; c < 2; c++) begin
        line_wdata_c[c][k] = map[FinalMap][unit_addr(comp_e'(c+1), ccol, 4'd7)][k%4];
      end
    end
  end

  tpz_ram_1rw #(
      .Depth(LineWords),
      .Width(WordSamples * SampleW)
  ) u_line_y (
      .clk  (clk),
      .en   ((state == StLoad || state == StStore) && luma_word),
      .we   (state == StStore),
      .addr (line_addr_y),
      .wdata(line_wdata_y),
      .rdata(line_rdata_y)
  );

  for (genvar c = 0; c < 2; c++) begin : g_line_c
    tpz_ram_1rw #(
        .Depth(ChromaLineWords),
        .Width(WordSamples * SampleW)
    ) u_line (
        .clk  (clk),
        .en   ((state == StLoad || state == StStore) && chroma_word),
        .we   (state == StStore),
        .addr (line_addr_c),
        .wdata(line_wdata_c[c]),
        .rdata(line_rdata_c[c])
    );
  end

  // The above-left corner of the next CTU is saved before this CTU's store
  // overwrites it, and the left column is taken from the final map at the end.
  always_ff @(posedge clk) begin
    if (read_valid) begin
      for (int k = 0; k < WordSamples; k++) begin
        above_y[int'(read_word)*WordSamples+k] <= line_rdata_y[k];
        if (read_word < 4'd4) begin
          for (int c = 0; c < 2; c++)
          above_c[c][int'(read_word[1:0])*WordSamples+k] <= line_rdata_c[c][k];
        end
      end
    end
    if (load_start) corner <= corner_next;
    if (read_valid && read_word == 4'd3) corner_next[0] <= line_rdata_y[WordSamples-1];
    if (read_valid && read_word == 4'd1) begin
      corner_next[1] <= line_rdata_c[0][WordSamples-1];
      corner_next[2] <= line_rdata_c[1][WordSamples-1];
    end
    if (store_start) begin
      for (int y = 0; y < CtuSize; y++) begin
        left_y[y] <= map[FinalMap][unit_addr(CompY, 4'd15, 4'(y/4))][4+y%4];
      end
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < CtuSize / 2; y++) begin
          left_c[c][y] <= map[FinalMap][unit_addr(comp_e'(c+1), 4'd7, 4'(y/4))][4+y%4];
        end
      end
    end
  end

  // Source of one neighbour unit
  typedef struct packed {
    logic line;
    logic [MapW-1:0] map_sel;
    logic [FsAddrW-1:0] addr;
    logic [4:0] pos;
    logic ok;
  } unit_ref_t;

  typedef enum logic [1:0] {
    CornerSaved,
    CornerLeft,
    CornerAbove,
    CornerMap
  } corner_e;

  logic chroma;
  logic [4:0] plane_units;
  logic [5:0] cols4;
  logic [5:0] rows4;
  logic [7:0] cur_z;
  logic [2:0][3:0] cu;

  assign chroma = ref_comp != CompY;
  assign plane_units = chroma ? 5'd8 : 5'd16;
  assign cols4 = chroma ? chroma_cols4 : luma_cols4;
  assign rows4 = chroma ? chroma_rows4 : luma_rows4;
  assign cur_z = zscan(ref_x4, ref_y4);

  function automatic logic [2:0][3:0] cu_region(input comp_e comp, input logic [3:0] x4,
                                                input logic [3:0] y4, input logic [2:0] log2);
    if (comp == CompY) return {x4, y4, 1'b0, log2};
    return {1'b0, x4[3:1], 1'b0, y4[3:1], 1'b0, log2 - 3'd1};
  endfunction

  assign cu = cu_region(ref_comp, ref_cu_x4, ref_cu_y4, ref_cu_log2);

  function automatic logic [MapW-1:0] map_of(input logic signed [5:0] ux,
                                             input logic signed [5:0] uy);
    if (ref_trial && ref_comp == CompY && in_region(
            ux, uy, ref_trial_x4, ref_trial_y4, ref_trial_log2
        ))
      return ref_trial_src;
    if (in_region(ux, uy, cu[2], cu[1], 3'(cu[0]))) return ref_src;
    return MapW'(FinalMap);
  endfunction

  // Gather stage: source, address and availability of every unit
  logic gather_chroma;
  logic gather_cr;
  logic [2:0] gather_log2;
  comp_e gather_comp;
  unit_ref_t [15:0] gather_left;
  unit_ref_t [15:0] gather_above;
  corner_e gather_corner_kind;
  logic [MapW-1:0] gather_corner_sel;
  logic [FsAddrW-1:0] gather_corner_addr;
  logic [4:0] gather_corner_pos;
  logic gather_corner_ok;

  always_ff @(posedge clk) begin
    if (ref_valid) begin
      gather_chroma <= chroma;
      gather_cr     <= ref_comp == CompCr;
      gather_comp   <= ref_comp;
      gather_log2   <= ref_log2;

      // Left column, bottom entry first
      for (int j = 0; j < 16; j++) begin
        logic signed [5:0] ux;
        logic signed [5:0] uy;
        unit_ref_t unit;
        ux = $signed({2'b00, ref_x4}) - 6'sd1;
        uy = $signed({2'b00, ref_y4}) + 6'(j);
        unit = '0;
        unit.pos = 5'(uy);
        unit.addr = unit_addr(ref_comp, 4'(ux), 4'(uy));
        if (ref_x4 == 4'd0) begin
          unit.line = 1'b1;
          unit.ok = left_ctu && uy < $signed({1'b0, plane_units}) &&
              {uy[5], uy} < $signed({1'b0, rows4});
        end else begin
          unit.map_sel = map_of(ux, uy);
          unit.ok = uy < $signed({1'b0, plane_units}) && {uy[5], uy} < $signed({1'b0, rows4}) &&
              zscan(4'(ux), 4'(uy)) < cur_z;
        end
        gather_left[j] <= unit;
      end

      // Above row, leftmost entry first
      for (int j = 0; j < 16; j++) begin
        logic signed [5:0] ux;
        logic signed [5:0] uy;
        unit_ref_t unit;
        ux = $signed({2'b00, ref_x4}) + 6'(j);
        uy = $signed({2'b00, ref_y4}) - 6'sd1;
        unit = '0;
        unit.pos = 5'(ux);
        unit.addr = unit_addr(ref_comp, 4'(ux), 4'(uy));
        if (ref_y4 == 4'd0) begin
          unit.line = 1'b1;
          unit.ok   = above_ctu && {ux[5], ux} < $signed({1'b0, cols4});
        end else begin
          unit.map_sel = map_of(ux, uy);
          unit.ok = ux < $signed({1'b0, plane_units}) && {ux[5], ux} < $signed({1'b0, cols4}) &&
              zscan(4'(ux), 4'(uy)) < cur_z;
        end
        gather_above[j] <= unit;
      end

      // Corner
      begin
        logic signed [5:0] ux;
        logic signed [5:0] uy;
        ux = $signed({2'b00, ref_x4}) - 6'sd1;
        uy = $signed({2'b00, ref_y4}) - 6'sd1;
        gather_corner_sel  <= map_of(ux, uy);
        gather_corner_addr <= unit_addr(ref_comp, 4'(ux), 4'(uy));
        gather_corner_pos  <= ref_x4 == 4'd0 ? 5'(uy) : 5'(ux);
        if (ref_x4 == 4'd0 && ref_y4 == 4'd0) begin
          gather_corner_ok   <= left_ctu && above_ctu;
          gather_corner_kind <= CornerSaved;
        end else if (ref_x4 == 4'd0) begin
          gather_corner_ok   <= left_ctu;
          gather_corner_kind <= CornerLeft;
        end else if (ref_y4 == 4'd0) begin
          gather_corner_ok   <= above_ctu;
          gather_corner_kind <= CornerAbove;
        end else begin
          gather_corner_ok   <= 1'b1;
          gather_corner_kind <= CornerMap;
        end
      end
    end
  end

  // Read stage: samples of every unit, placed by block size
  always_comb begin
    logic [4:0] side_units;
    side_units  = 5'd2 << (gather_log2 - 3'd2);
    ref_samples = '0;
    ref_avail   = '0;

    for (int j = 0; j < 16; j++) begin
      unit_t value;
      logic [4:0] pos;
      pos   = gather_left[j].pos;
      value = map[gather_left[j].map_sel][gather_left[j].addr];
      if (gather_left[j].line) begin
        for (int s = 0; s < 4; s++) begin
          value[4+s] = gather_chroma ? left_c[gather_cr][5'(4*pos+5'(s))] : left_y[6'(4*pos+6'(s))];
        end
      end
      if (5'(j) < side_units) begin
        for (int s = 0; s < 4; s++) begin
          int index;
          index = int'(side_units) * 4 - 1 - (4 * j + s);
          ref_samples[index] = value[4+s];
          ref_avail[index] = gather_left[j].ok;
        end
      end
    end

    for (int j = 0; j < 16; j++) begin
      unit_t value;
      logic [4:0] pos;
      pos   = gather_above[j].pos;
      value = map[gather_above[j].map_sel][gather_above[j].addr];
      if (gather_above[j].line) begin
        for (int s = 0; s < 4; s++) begin
          value[s] = gather_chroma ? above_c[gather_cr][6'(4*pos+6'(s))] : above_y[7'(4*pos+7'(s))];
        end
      end
      if (5'(j) < side_units) begin
        for (int s = 0; s < 4; s++) begin
          int index;
          index = int'(side_units) * 4 + 1 + 4 * j + s;
          ref_samples[index] = value[s];
          ref_avail[index] = gather_above[j].ok;
        end
      end
    end

    begin
      sample_t value;
      logic [4:0] pos;
      pos = gather_corner_pos;
      case (gather_corner_kind)
        CornerSaved: value = corner[gather_comp];
        CornerLeft:
        value = gather_chroma ? left_c[gather_cr][5'(4*pos+5'd3)] : left_y[6'(4*pos+6'd3)];
        CornerAbove:
        value = gather_chroma ? above_c[gather_cr][6'(4*pos+6'd3)] : above_y[7'(4*pos+7'd3)];
        default: value = map[gather_corner_sel][gather_corner_addr][7];
      endcase
      ref_samples[int'(side_units)*4] = value;
      ref_avail[int'(side_units)*4]   = gather_corner_ok;
    end
  end

  // Map writes: block edges into a slot map and a region copy between maps.
  // The two may come in one cycle only for different components. The
  // bottom-right sample of a unit is kept in both fields, because the
  // above-left corner of a block can sit on the bottom row of its own block
  // or on the right column, and we read it from the right column.
  always_ff @(posedge clk) begin
    if (copy_valid) begin
      for (int a = 0; a < FsWords; a++) begin
        comp_e comp;
        logic [3:0] ux;
        logic [3:0] uy;
        comp = a < FsCbBase ? CompY : (a < FsCrBase ? CompCb : CompCr);
        ux   = a < FsCbBase ? 4'(a % 16) : 4'((a - FsCbBase) % 8);
        uy   = a < FsCbBase ? 4'(a / 16) : 4'(((a - FsCbBase) % 64) / 8);
        if (comp == copy_comp && in_region(
                {2'b00, ux}, {2'b00, uy}, copy_x4, copy_y4, copy_log2
            )) begin
          map[copy_to][a] <= map[copy_from][a];
        end
      end
    end
    if (edge_valid) begin
      logic [3:0] span;
      logic [3:0] last;
      span = 4'd1 << (edge_log2 - 3'd2);
      last = span - 4'd1;
      for (int k = 0; k < 8; k++) begin
        if (4'(k) < span) begin
          for (int s = 0; s < 4; s++) begin
            map[edge_map][unit_addr(
                edge_comp, edge_x4+4'(k), edge_y4+last
            )][s] <= edge_bottom[4*k+s];
            map[edge_map][unit_addr(
                edge_comp, edge_x4+last, edge_y4+4'(k)
            )][4+s] <= edge_right[4*k+s];
          end
          map[edge_map][unit_addr(edge_comp, edge_x4+4'(k), edge_y4+last)][7] <= edge_bottom[4*k+3];
          map[edge_map][unit_addr(edge_comp, edge_x4+last, edge_y4+4'(k))][3] <= edge_right[4*k+3];
        end
      end
    end
  end

endmodule
