// Reconstructed edges of the CTU and reference assembly for lane jobs.
// Every 4x4 unit keeps its bottom row and right column in five maps, the final
// map and one per scratch slot. The maps sit in RAM banks, bottom rows banked
// by unit column and right columns by unit row, so a job's above row and left
// column come out of one read of every bank. A copy moves only the bottom row
// and right column of its region, which are the only units of a region that
// later jobs read, so it takes one read and one write of the banks.
module tpz_tree_edge
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned NumMaps = ScratchSlots + 1,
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

  localparam int unsigned LumaAbove = 128;
  localparam int unsigned ChromaAbove = 64;
  localparam int unsigned WordSamples = 16;
  localparam int unsigned NumComps = 3;
  localparam int unsigned LumaBanks = 16;
  localparam int unsigned ChromaBanks = 8;
  localparam int unsigned BankAddrW = MapW + 4;
  // A bank holds 80 words at most, 40 in chroma. We declare 128 so that the
  // wrapper puts each bank in one regfile macro instead of flops.
  localparam int unsigned BankDepth = 128;

  localparam int unsigned FieldBottom = 0;
  localparam int unsigned FieldRight = 1;

  // Samples 0 to 3 of a bottom row left to right, of a right column top to bottom
  typedef logic [3:0][SampleW-1:0] field_t;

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

  function automatic logic [4:0] span_of(input logic [2:0] log2);
    return 5'd1 << (log2 - 3'd2);
  endfunction

  // Position of bank k within a run of units starting at unit start
  function automatic logic [3:0] bank_offset(input logic [3:0] k, input logic [3:0] start,
                                             input logic narrow);
    return (k - start) & (narrow ? 4'd7 : 4'd15);
  endfunction

  // Registered writes and line starts
  logic load_start;
  logic store_start;
  logic store_read;
  logic edge_valid;
  logic [MapW-1:0] edge_map;
  comp_e edge_comp;
  logic [3:0] edge_x4;
  logic [3:0] edge_y4;
  logic [2:0] edge_log2;
  logic [31:0][SampleW-1:0] edge_bottom;
  logic [31:0][SampleW-1:0] edge_right;
  logic copy_valid;
  logic [MapW-1:0] copy_to;
  comp_e copy_comp;
  logic [3:0] copy_x4;
  logic [3:0] copy_y4;
  logic [2:0] copy_log2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_start  <= 1'b0;
      store_start <= 1'b0;
      store_read  <= 1'b0;
      edge_valid  <= 1'b0;
      copy_valid  <= 1'b0;
    end else begin
      load_start  <= load_start_in;
      store_start <= store_start_in;
      store_read  <= store_start;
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
    copy_to     <= copy_to_in;
    copy_comp   <= copy_comp_in;
    copy_x4     <= copy_x4_in;
    copy_y4     <= copy_y4_in;
    copy_log2   <= copy_log2_in;
  end

  // Map banks, by component and field. The chroma components use banks 0 to 7.
  logic [NumComps-1:0][1:0][LumaBanks-1:0] bank_rd_en;
  logic [NumComps-1:0][1:0][LumaBanks-1:0][BankAddrW-1:0] bank_rd_addr;
  logic [NumComps-1:0][1:0][LumaBanks-1:0] bank_wr_en;
  logic [NumComps-1:0][1:0][LumaBanks-1:0][BankAddrW-1:0] bank_wr_addr;
  field_t [NumComps-1:0][1:0][LumaBanks-1:0] bank_wr_data;
  field_t [NumComps-1:0][1:0][LumaBanks-1:0] bank_rd_data;

  for (genvar c = 0; c < NumComps; c++) begin : g_comp
    for (genvar f = 0; f < 2; f++) begin : g_field
      for (genvar k = 0; k < LumaBanks; k++) begin : g_bank
        if (c == 0 || k < ChromaBanks) begin : g_used
          tpz_tree_edge_bank #(
              .Depth(BankDepth),
              .Width($bits(field_t))
          ) u_bank (
              .clk    (clk),
              .rst_n  (rst_n),
              .wr_en  (bank_wr_en[c][f][k]),
              .wr_addr(bank_wr_addr[c][f][k]),
              .wr_data(bank_wr_data[c][f][k]),
              .rd_en  (bank_rd_en[c][f][k]),
              .rd_addr(bank_rd_addr[c][f][k]),
              .rd_data(bank_rd_data[c][f][k])
          );
        end else begin : g_mirror
          // Chroma runs wrap at eight units, so banks 8 to 15 mirror 0 to 7
          assign bank_rd_data[c][f][k] = bank_rd_data[c][f][k-ChromaBanks];
        end
      end
    end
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

  // The CTU's bottom row goes back to the line. Its final map words were read
  // in the store_start cycle, and the banks hold them while the store runs.
  always_comb begin
    for (int k = 0; k < WordSamples; k++) begin
      line_wdata_y[k] = bank_rd_data[CompY][FieldBottom][4*word_count[1:0]+k/4][k%4];
      for (int c = 0; c < 2; c++) begin
        line_wdata_c[c][k] = bank_rd_data[c+1][FieldBottom][4*word_count[0]+k/4][k%4];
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
    if (store_read) begin
      for (int y = 0; y < CtuSize; y++) begin
        left_y[y] <= bank_rd_data[CompY][FieldRight][y/4][y%4];
      end
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < CtuSize / 2; y++) begin
          left_c[c][y] <= bank_rd_data[c+1][FieldRight][y/4][y%4];
        end
      end
    end
  end

  // Request decode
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
  logic corner_in_map;

  assign chroma = ref_comp != CompY;
  assign plane_units = chroma ? 5'd8 : 5'd16;
  assign cols4 = chroma ? chroma_cols4 : luma_cols4;
  assign rows4 = chroma ? chroma_rows4 : luma_rows4;
  assign cur_z = zscan(ref_x4, ref_y4);
  assign corner_in_map = ref_x4 != 4'd0 && ref_y4 != 4'd0;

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

  // Gather addresses. Bank k of the bottom rows reads the above unit in its
  // column, and bank k of the right columns the left unit in its row. The
  // corner unit shares a bank with the last unit of a 16-unit run (8 in
  // chroma), which then lies past the plane and is never available, so the
  // corner takes that bank.
  logic [1:0][LumaBanks-1:0][BankAddrW-1:0] gather_addr;

  always_comb begin
    for (int k = 0; k < LumaBanks; k++) begin
      logic signed [5:0] ux;
      logic signed [5:0] uy;

      ux = $signed({2'b00, ref_x4}) + $signed({2'b00, bank_offset(4'(k), ref_x4, chroma)});
      uy = $signed({2'b00, ref_y4}) - 6'sd1;
      if (corner_in_map && bank_offset(4'(k), ref_x4 - 4'd1, chroma) == 4'd0) begin
        ux = $signed({2'b00, ref_x4}) - 6'sd1;
      end
      gather_addr[FieldBottom][k] = {map_of(ux, uy), 4'(uy)};

      ux = $signed({2'b00, ref_x4}) - 6'sd1;
      uy = $signed({2'b00, ref_y4}) + $signed({2'b00, bank_offset(4'(k), ref_y4, chroma)});
      if (corner_in_map && bank_offset(4'(k), ref_y4 - 4'd1, chroma) == 4'd0) begin
        uy = $signed({2'b00, ref_y4}) - 6'sd1;
      end
      gather_addr[FieldRight][k] = {map_of(ux, uy), 4'(ux)};
    end
  end

  // Gather stage: availability of every unit. It loads in every cycle, because
  // the refs are used only in the cycle after a request is taken.
  comp_e gather_comp;
  logic gather_chroma;
  logic gather_cr;
  logic [3:0] gather_x4;
  logic [3:0] gather_y4;
  logic [2:0] gather_log2;
  logic [15:0] gather_left_ok;
  logic [15:0] gather_above_ok;
  corner_e gather_corner_kind;
  logic [MapW-1:0] gather_corner_map;
  logic gather_corner_ok;

  always_ff @(posedge clk) begin
    gather_comp   <= ref_comp;
    gather_chroma <= chroma;
    gather_cr     <= ref_comp == CompCr;
    gather_x4     <= ref_x4;
    gather_y4     <= ref_y4;
    gather_log2   <= ref_log2;

    // Left column, bottom entry first
    for (int j = 0; j < 16; j++) begin
      logic signed [5:0] uy;
      uy = $signed({2'b00, ref_y4}) + 6'(j);
      if (ref_x4 == 4'd0) begin
        gather_left_ok[j] <= left_ctu && uy < $signed({1'b0, plane_units}) &&
            {uy[5], uy} < $signed({1'b0, rows4});
      end else begin
        gather_left_ok[j] <= uy < $signed({1'b0, plane_units}) &&
            {uy[5], uy} < $signed({1'b0, rows4}) && zscan(ref_x4 - 4'd1, 4'(uy)) < cur_z;
      end
    end

    // Above row, leftmost entry first
    for (int j = 0; j < 16; j++) begin
      logic signed [5:0] ux;
      ux = $signed({2'b00, ref_x4}) + 6'(j);
      if (ref_y4 == 4'd0) begin
        gather_above_ok[j] <= above_ctu && {ux[5], ux} < $signed({1'b0, cols4});
      end else begin
        gather_above_ok[j] <= ux < $signed({1'b0, plane_units}) &&
            {ux[5], ux} < $signed({1'b0, cols4}) && zscan(4'(ux), ref_y4 - 4'd1) < cur_z;
      end
    end

    // Corner
    begin
      logic signed [5:0] ux;
      logic signed [5:0] uy;
      ux = $signed({2'b00, ref_x4}) - 6'sd1;
      uy = $signed({2'b00, ref_y4}) - 6'sd1;
      gather_corner_map <= map_of(ux, uy);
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

  // Corner freshness. A block or copy writes the bottom field of its bottom
  // row and the right field of its right column, so the bottom-right sample
  // of a unit is current in only one of the two fields. This bit is set when
  // the bottom field was written last.
  logic [NumMaps-1:0][15:0][15:0] fresh_y;
  logic [1:0][NumMaps-1:0][7:0][7:0] fresh_c;

  // Boundary writes of each component, from a copy or from a block's edges
  logic [NumComps-1:0] write_copy;
  logic [NumComps-1:0] write_valid;
  logic [NumComps-1:0][MapW-1:0] write_map;
  logic [NumComps-1:0][3:0] write_x4;
  logic [NumComps-1:0][3:0] write_y4;
  logic [NumComps-1:0][4:0] write_span;

  always_comb begin
    for (int c = 0; c < NumComps; c++) begin
      write_copy[c] = copy_valid && copy_comp == comp_e'(c);
      write_valid[c] = write_copy[c] || edge_valid && edge_comp == comp_e'(c);
      write_map[c] = write_copy[c] ? copy_to : edge_map;
      write_x4[c] = write_copy[c] ? copy_x4 : edge_x4;
      write_y4[c] = write_copy[c] ? copy_y4 : edge_y4;
      write_span[c] = span_of(write_copy[c] ? copy_log2 : edge_log2);
    end
  end

  typedef struct packed {
    logic write;
    logic bottom;
  } fresh_update_t;

  function automatic fresh_update_t fresh_update(input int c, input logic [MapW-1:0] map,
                                                 input int x, input int y);
    int first_x;
    int first_y;
    int last_x;
    int last_y;
    fresh_update_t update;
    first_x = int'(write_x4[c]);
    first_y = int'(write_y4[c]);
    last_x  = first_x + int'(write_span[c]) - 1;
    last_y  = first_y + int'(write_span[c]) - 1;
    update  = '0;
    if (write_valid[c] && write_map[c] == map) begin
      if (y == last_y && x >= first_x && x <= last_x) update = '{write: 1'b1, bottom: 1'b1};
      else if (x == last_x && y >= first_y && y < last_y) update = '{write: 1'b1, bottom: 1'b0};
    end
    return update;
  endfunction

  always_ff @(posedge clk) begin
    for (int m = 0; m < NumMaps; m++) begin
      for (int y = 0; y < 16; y++) begin
        for (int x = 0; x < 16; x++) begin
          fresh_update_t update;
          update = fresh_update(int'(CompY), MapW'(m), x, y);
          if (update.write) fresh_y[m][y][x] <= update.bottom;
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            fresh_update_t update;
            update = fresh_update(c + 1, MapW'(m), x, y);
            if (update.write) fresh_c[c][m][y][x] <= update.bottom;
          end
        end
      end
    end
  end

  // Bank ports. A copy reads its source in its input cycle and writes the
  // destination in the next, so a request in that next cycle already sees it
  // through the bank bypass. A copy must not meet a request of its component
  // in one cycle, because both need the read ports.
  logic [4:0] copy_span_in;

  assign copy_span_in = span_of(copy_log2_in);

  always_comb begin
    for (int c = 0; c < NumComps; c++) begin
      for (int f = 0; f < 2; f++) begin
        for (int k = 0; k < LumaBanks; k++) begin
          logic [3:0] copy_start;
          logic [3:0] copy_across;
          logic [3:0] copy_line;
          logic [3:0] write_start;
          logic [3:0] write_across;
          logic [3:0] write_line;
          logic [3:0] offset;

          // Read
          copy_start  = f == FieldBottom ? copy_x4_in : copy_y4_in;
          copy_across = f == FieldBottom ? copy_y4_in : copy_x4_in;
          copy_line   = 4'({1'b0, copy_across} + copy_span_in - 5'd1);
          if (copy_valid_in && copy_comp_in == comp_e'(c)) begin
            bank_rd_en[c][f][k]   = {1'b0, bank_offset(4'(k), copy_start, c != 0)} < copy_span_in;
            bank_rd_addr[c][f][k] = {copy_from_in, copy_line};
          end else if (store_start) begin
            bank_rd_en[c][f][k]   = 1'b1;
            bank_rd_addr[c][f][k] = {MapW'(FinalMap), c == 0 ? 4'd15 : 4'd7};
          end else begin
            bank_rd_en[c][f][k]   = ref_valid && ref_comp == comp_e'(c);
            bank_rd_addr[c][f][k] = gather_addr[f][k];
          end

          // Write
          write_start = f == FieldBottom ? write_x4[c] : write_y4[c];
          write_across = f == FieldBottom ? write_y4[c] : write_x4[c];
          write_line = 4'({1'b0, write_across} + write_span[c] - 5'd1);
          offset = bank_offset(4'(k), write_start, c != 0);
          bank_wr_en[c][f][k] = write_valid[c] && {1'b0, offset} < write_span[c];
          bank_wr_addr[c][f][k] = {write_map[c], write_line};
          if (write_copy[c]) begin
            bank_wr_data[c][f][k] = bank_rd_data[c][f][k];
          end else if (f == FieldBottom) begin
            bank_wr_data[c][f][k] = edge_bottom[4*offset[2:0]+:4];
          end else begin
            bank_wr_data[c][f][k] = edge_right[4*offset[2:0]+:4];
          end
        end
      end
    end
  end

  // Read stage. Each side is rotated once by the block's start, so that unit j
  // of the result is the unit at start + j and the last one is the corner's
  // unit. Chroma lines and banks are repeated to the luma widths, which gives
  // the same wrap as the chroma plane.
  function automatic field_t [LumaBanks-1:0] rotate_side(input field_t [LumaBanks-1:0] side,
                                                         input logic [3:0] start);
    field_t [LumaBanks-1:0] rotated;
    rotated = side;
    if (start[0]) rotated = {rotated[0], rotated[15:1]};
    if (start[1]) rotated = {rotated[1:0], rotated[15:2]};
    if (start[2]) rotated = {rotated[3:0], rotated[15:4]};
    if (start[3]) rotated = {rotated[7:0], rotated[15:8]};
    return rotated;
  endfunction

  function automatic field_t [2*LumaBanks-1:0] rotate_line(input field_t [2*LumaBanks-1:0] line,
                                                           input logic [3:0] start);
    field_t [2*LumaBanks-1:0] rotated;
    rotated = line;
    if (start[0]) rotated = {rotated[0], rotated[31:1]};
    if (start[1]) rotated = {rotated[1:0], rotated[31:2]};
    if (start[2]) rotated = {rotated[3:0], rotated[31:4]};
    if (start[3]) rotated = {rotated[7:0], rotated[31:8]};
    return rotated;
  endfunction

  field_t [LumaBanks-1:0] left_units;
  field_t [2*LumaBanks-1:0] above_units;
  logic corner_fresh;

  always_comb begin
    field_t [  LumaBanks-1:0] left_source;
    field_t [2*LumaBanks-1:0] above_source;
    left_source  = gather_chroma ? {2{left_c[gather_cr]}} : left_y;
    above_source = gather_chroma ? {2{above_c[gather_cr]}} : above_y;
    if (gather_x4 != 4'd0) left_source = bank_rd_data[gather_comp][FieldRight];
    if (gather_y4 != 4'd0) above_source = {2{bank_rd_data[gather_comp][FieldBottom]}};
    left_units  = rotate_side(left_source, gather_y4);
    above_units = rotate_line(above_source, gather_x4);
  end

  always_comb begin
    logic [3:0] cx;
    logic [3:0] cy;
    cx = gather_x4 - 4'd1;
    cy = gather_y4 - 4'd1;
    case (gather_comp)
      CompCb:  corner_fresh = fresh_c[0][gather_corner_map][cy[2:0]][cx[2:0]];
      CompCr:  corner_fresh = fresh_c[1][gather_corner_map][cy[2:0]][cx[2:0]];
      default: corner_fresh = fresh_y[gather_corner_map][cy][cx];
    endcase
  end

  // Samples placed by block size
  always_comb begin
    logic [4:0] side_units;
    side_units  = 5'd2 << (gather_log2 - 3'd2);
    ref_samples = '0;
    ref_avail   = '0;

    for (int j = 0; j < 16; j++) begin
      if (5'(j) < side_units) begin
        for (int s = 0; s < 4; s++) begin
          int index;
          index = int'(side_units) * 4 - 1 - (4 * j + s);
          ref_samples[index] = left_units[j][s];
          ref_avail[index] = gather_left_ok[j];
          index = int'(side_units) * 4 + 1 + 4 * j + s;
          ref_samples[index] = above_units[j][s];
          ref_avail[index] = gather_above_ok[j];
        end
      end
    end

    case (gather_corner_kind)
      CornerSaved: ref_samples[int'(side_units)*4] = corner[gather_comp];
      CornerLeft: ref_samples[int'(side_units)*4] = left_units[15][3];
      CornerAbove: ref_samples[int'(side_units)*4] = above_units[31][3];
      default:
      ref_samples[int'(side_units)*4] = corner_fresh ? above_units[31][3] : left_units[15][3];
    endcase
    ref_avail[int'(side_units)*4] = gather_corner_ok;
  end

endmodule
