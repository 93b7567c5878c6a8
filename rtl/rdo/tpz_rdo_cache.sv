// Original sample cache for two CTUs, one copy shared by both lanes. Quads of
// four samples sit in four banks, quad (row, col4) in bank col4[1:0] ^ {row[0],
// row[1]}, so every beat takes exactly one quad from each bank. A bank has two
// data RAMs, its sides, split by col4[2] and a third holding their XOR, which
// lets lane 1 rebuild a quad from the other side when both lanes want one side.
module tpz_rdo_cache
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              fill_start,
    input  logic                                              fill_region,
    input  slot_t                                             fill_slot,
    output logic                                              fill_done,
           tpz_src_rd_if.reader                               src_rd,
    input  cache_req_t          [NumLanes-1:0]                read_req,
    output sample_t             [NumLanes-1:0][BeatElems-1:0] read_data
);

  localparam int unsigned FillW = 8;
  localparam int unsigned BankW = 2;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [CacheAddrW-1:0] cache_addr_t;
  typedef logic [QuadW-1:0] quad_t;

  typedef struct packed {
    bank_t bank;
    logic side;
    cache_addr_t addr;
  } quad_place_t;

  // Bank, side and address of quad (row, col4) of a component in a region. The
  // address is the source slot word that holds the quad.
  function automatic quad_place_t quad_place(input logic region, input comp_e comp,
                                             input logic [5:0] row, input logic [3:0] col4);
    quad_place_t place;
    logic [7:0] word;
    place.bank = col4[1:0] ^ {row[0], row[1]};
    place.side = col4[2];
    case (comp)
      CompY:   word = {1'b0, row, col4[3]};
      CompCb:  word = 8'(SrcCbBase) + 8'(row[4:0]);
      default: word = 8'(SrcCrBase) + 8'(row[4:0]);
    endcase
    place.addr = region ? CacheAddrW'(word) + CacheAddrW'(CacheCtuWords) : CacheAddrW'(word);
    return place;
  endfunction

  // Fill sequencer: a slot word read every cycle, all eight quads written the next
  logic filling;
  logic [FillW-1:0] fill_count;
  logic region_q;
  slot_t slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= 1'b0;
      fill_count <= '0;
      fill_done <= 1'b0;
    end else begin
      fill_done <= 1'b0;
      if (fill_start) begin
        filling <= 1'b1;
        fill_count <= '0;
      end else if (filling) begin
        fill_count <= fill_count + FillW'(1);
        if (fill_count == FillW'(SrcWords)) begin
          filling   <= 1'b0;
          fill_done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      region_q <= fill_region;
      slot_q   <= fill_slot;
    end
  end

  assign src_rd.en   = filling && fill_count < FillW'(SrcWords);
  assign src_rd.slot = slot_q;
  assign src_rd.addr = SrcAddrW'(fill_count);

  // Quads of the arriving slot word. Quads q and q + 4 of a word land in the
  // same bank at the same address, one on each side, so the XOR RAM is written
  // with them and never needs a read.
  logic write_en;
  logic [7:0] write_word;
  cache_addr_t write_addr;
  quad_t [CacheBanks-1:0][1:0] write_data;

  always_comb begin
    logic [1:0] row_low;
    write_en   = filling && fill_count != '0;
    write_word = 8'(fill_count - FillW'(1));
    write_addr = region_q ? CacheAddrW'(write_word) + CacheAddrW'(CacheCtuWords)
                          : CacheAddrW'(write_word);
    row_low    = write_word < 8'(SrcCbBase) ? write_word[2:1] : write_word[1:0];
    write_data = '0;
    for (int quad = 0; quad < 8; quad++) begin
      write_data[2'(quad)^{row_low[0], row_low[1]}][quad/4] = src_rd.rdata[quad*QuadW+:QuadW];
    end
  end

  // Read places of the four quads of each lane's beat
  quad_place_t [NumLanes-1:0][3:0] read_place;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int q = 0; q < 4; q++) begin
        logic [5:0] row;
        logic [3:0] col4;
        case (read_req[lane].log2_size)
          3'd2: begin
            row  = read_req[lane].row + 6'(q);
            col4 = read_req[lane].col4;
          end
          3'd3: begin
            row  = read_req[lane].row + 6'(q / 2);
            col4 = read_req[lane].col4 + 4'(q % 2);
          end
          default: begin
            row  = read_req[lane].row;
            col4 = read_req[lane].col4 + 4'(q);
          end
        endcase
        read_place[lane][q] = quad_place(read_req[lane].region, read_req[lane].comp, row, col4);
      end
    end
  end

  // What each lane wants from each bank
  logic [NumLanes-1:0][CacheBanks-1:0] want_side;
  cache_addr_t [NumLanes-1:0][CacheBanks-1:0] want_addr;

  always_comb begin
    want_side = '0;
    want_addr = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int q = 0; q < 4; q++) begin
        want_side[lane][read_place[lane][q].bank] = read_place[lane][q].side;
        want_addr[lane][read_place[lane][q].bank] = read_place[lane][q].addr;
      end
    end
  end

  // Bank ports. Lane 0 always reads its side directly. When lane 1 wants a
  // different word of the same side, it reads the other side and the XOR RAM
  // at its own address instead, so neither lane ever waits.
  logic [CacheBanks-1:0] clash;
  logic [CacheBanks-1:0][1:0] side_rd_en;
  cache_addr_t [CacheBanks-1:0][1:0] side_rd_addr;
  quad_t [CacheBanks-1:0][1:0] side_rd_data;
  quad_t [CacheBanks-1:0] xor_rd_data;

  always_comb begin
    for (int k = 0; k < CacheBanks; k++) begin
      clash[k] = read_req[0].valid && read_req[1].valid && want_side[0][k] == want_side[1][k]
          && want_addr[0][k] != want_addr[1][k];
      for (int side = 0; side < 2; side++) begin
        logic lane0_here;
        logic lane1_here;
        lane0_here = read_req[0].valid && want_side[0][k] == side[0];
        lane1_here = read_req[1].valid && (want_side[1][k] == side[0]) != clash[k];
        side_rd_en[k][side] = lane0_here || lane1_here;
        side_rd_addr[k][side] = lane0_here ? want_addr[0][k] : want_addr[1][k];
      end
    end
  end

  for (genvar k = 0; k < CacheBanks; k++) begin : g_bank
    for (genvar side = 0; side < 2; side++) begin : g_side
      tpz_ram_1r1w #(
          .Depth(CacheDepth),
          .Width(QuadW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_en),
          .wr_addr(write_addr),
          .wr_data(write_data[k][side]),
          .rd_en  (side_rd_en[k][side]),
          .rd_addr(side_rd_addr[k][side]),
          .rd_data(side_rd_data[k][side])
      );
    end

    tpz_ram_1r1w #(
        .Depth(CacheDepth),
        .Width(QuadW)
    ) u_xor (
        .clk    (clk),
        .wr_en  (write_en),
        .wr_addr(write_addr),
        .wr_data(write_data[k][0] ^ write_data[k][1]),
        .rd_en  (clash[k]),
        .rd_addr(want_addr[1][k]),
        .rd_data(xor_rd_data[k])
    );
  end

  // Return path, one cycle after the request
  logic [NumLanes-1:0][CacheBanks-1:0] side_q;
  logic [CacheBanks-1:0] clash_q;
  bank_t [NumLanes-1:0][3:0] read_bank_q;
  quad_t [NumLanes-1:0][CacheBanks-1:0] bank_data;

  always_ff @(posedge clk) begin
    side_q  <= want_side;
    clash_q <= clash;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int q = 0; q < 4; q++) begin
        read_bank_q[lane][q] <= read_place[lane][q].bank;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < CacheBanks; k++) begin
      bank_data[0][k] = side_rd_data[k][side_q[0][k]];
      bank_data[1][k] = clash_q[k] ? side_rd_data[k][!side_q[1][k]] ^ xor_rd_data[k]
                                   : side_rd_data[k][side_q[1][k]];
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int e = 0; e < BeatElems; e++) begin
        read_data[lane][e] = bank_data[lane][read_bank_q[lane][e/4]][(e%4)*SampleW+:SampleW];
      end
    end
  end

endmodule
