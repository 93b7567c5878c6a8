// Original sample cache for two CTUs, shared by both lanes. We keep 4-sample
// quads in four banks, quad (row, col4) in bank col4[1:0] ^ {row[0], row[1]},
// so the four quads of any beat fall in different banks. Each bank has two
// halves by col4[2], which lets a fill write a whole slot word every cycle, and
// is held twice, one copy per lane.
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

  typedef struct packed {
    logic [1:0] bank;
    logic half;
    logic [CacheAddrW-1:0] addr;
  } quad_place_t;

  // Bank, half and address of quad (row, col4) of a component in a region
  function automatic quad_place_t quad_place(input logic region, input comp_e comp,
                                             input logic [5:0] row, input logic [3:0] col4);
    quad_place_t place;
    logic [7:0] local_addr;
    place.bank = col4[1:0] ^ {row[0], row[1]};
    place.half = col4[2];
    case (comp)
      CompY:   local_addr = {1'b0, row, col4[3]};
      CompCb:  local_addr = 8'd128 + 8'(row[4:0]);
      default: local_addr = 8'd160 + 8'(row[4:0]);
    endcase
    place.addr = region ? CacheAddrW'(local_addr) + CacheAddrW'(CacheCtuWords)
                        : CacheAddrW'(local_addr);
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

  // Quads of the word that arrives from the slot
  logic write_en;
  logic [7:0] write_word;
  logic [CacheBanks-1:0][1:0][CacheAddrW-1:0] fill_addr;
  logic [CacheBanks-1:0][1:0][QuadW-1:0] fill_data;

  always_comb begin
    comp_e comp;
    logic [5:0] row;
    logic [3:0] col4_base;
    quad_place_t place;
    write_en   = filling && fill_count != '0;
    write_word = 8'(fill_count - FillW'(1));
    if (write_word < 8'(SrcCbBase)) begin
      comp = CompY;
      row = write_word[6:1];
      col4_base = {write_word[0], 3'b000};
    end else if (write_word < 8'(SrcCrBase)) begin
      comp = CompCb;
      row = 6'(write_word - 8'(SrcCbBase));
      col4_base = '0;
    end else begin
      comp = CompCr;
      row = 6'(write_word - 8'(SrcCrBase));
      col4_base = '0;
    end
    fill_addr = '0;
    fill_data = '0;
    for (int quad = 0; quad < 8; quad++) begin
      place = quad_place(region_q, comp, row, col4_base + 4'(quad));
      fill_addr[place.bank][place.half] = place.addr;
      fill_data[place.bank][place.half] = src_rd.rdata[quad*QuadW+:QuadW];
    end
  end

  // Reads: quad q of a beat and where it sits
  quad_place_t [NumLanes-1:0][3:0] read_place;
  logic [NumLanes-1:0][CacheBanks-1:0][1:0][CacheAddrW-1:0] bank_rd_addr;
  logic [NumLanes-1:0][CacheBanks-1:0][1:0] bank_rd_en;
  logic [NumLanes-1:0][CacheBanks-1:0][1:0][QuadW-1:0] bank_rd_data;
  logic [NumLanes-1:0][3:0][2:0] read_bank_q;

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
      bank_rd_addr[lane] = '0;
      bank_rd_en[lane]   = '0;
      for (int q = 0; q < 4; q++) begin
        bank_rd_addr[lane][read_place[lane][q].bank][read_place[lane][q].half] =
            read_place[lane][q].addr;
        bank_rd_en[lane][read_place[lane][q].bank][read_place[lane][q].half] = read_req[lane].valid;
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    for (genvar k = 0; k < CacheBanks; k++) begin : g_bank
      for (genvar half = 0; half < 2; half++) begin : g_half
        tpz_ram_1r1w #(
            .Depth(CacheDepth),
            .Width(QuadW)
        ) u_ram (
            .clk    (clk),
            .wr_en  (write_en),
            .wr_addr(fill_addr[k][half]),
            .wr_data(fill_data[k][half]),
            .rd_en  (bank_rd_en[lane][k][half]),
            .rd_addr(bank_rd_addr[lane][k][half]),
            .rd_data(bank_rd_data[lane][k][half])
        );
      end
    end

    always_ff @(posedge clk) begin
      for (int q = 0; q < 4; q++) begin
        read_bank_q[lane][q] <= {read_place[lane][q].bank, read_place[lane][q].half};
      end
    end

    always_comb begin
      for (int e = 0; e < BeatElems; e++) begin
        read_data[lane][e] = bank_rd_data[lane][read_bank_q[lane][e/4][2:1]]
            [read_bank_q[lane][e/4][0]][(e%4)*SampleW+:SampleW];
      end
    end
  end

endmodule
