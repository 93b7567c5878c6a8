// Turns beats of rows into beats of columns, or back, through sixteen banks.
// Element (a, c) of a block (row a, column c) sits in a bank chosen so that the
// sixteen elements of a row beat and of a column beat always fall in different
// banks, for every block size. A block is read out from the cycle after its last
// beat is written, and the two buffers let the next block come in meanwhile.
module tpz_rdo_transpose
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit WriteRows = 1'b1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  beat_t                 beat_in,
    input  coef_t [BeatElems-1:0] data_in,
    output beat_t                 beat_out,
    output coef_t [BeatElems-1:0] data_out
);

  localparam int unsigned Banks = BeatElems;
  localparam int unsigned BankDepth = 2 * MaxBeats;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  typedef struct packed {
    logic [3:0] bank;
    logic [5:0] addr;
  } place_t;

  // Bank and address of element e of beat b, a row beat or a column beat
  function automatic place_t element_place(
      input logic [2:0] log2_size, input logic [BeatIdxW-1:0] beat, input int e, input logic rows);
    logic [4:0] a;
    logic [4:0] c;
    logic [4:0] along;
    logic [4:0] across;
    place_t spot;
    case (log2_size)
      3'd2: begin
        along  = 5'(e / 4);
        across = 5'(e % 4);
      end
      3'd3: begin
        along  = 5'({beat[1:0], 1'b0}) + 5'(e / 8);
        across = 5'(e % 8);
      end
      3'd4: begin
        along  = 5'(beat[3:0]);
        across = 5'(e);
      end
      default: begin
        along  = beat[5:1];
        across = rows ? 5'({e[3:0], beat[0]}) : 5'({beat[0], e[3:0]});
      end
    endcase
    a = rows ? along : across;
    c = rows ? across : along;
    case (log2_size)
      3'd2: begin
        spot.bank = 4'({a[1:0], c[1:0]});
        spot.addr = '0;
      end
      3'd3: begin
        spot.bank = {a[0], 3'(a[2:0] + c[2:0])};
        spot.addr = 6'(a[2:1]);
      end
      3'd4: begin
        spot.bank = 4'(a[3:0] + c[3:0]);
        spot.addr = 6'(a[3:0]);
      end
      default: begin
        spot.bank = 4'(a[3:0] + c[4:1]);
        spot.addr = {a, c[0]};
      end
    endcase
    return spot;
  endfunction

  // Write side
  logic write_buf;
  place_t [Banks-1:0] write_place;
  logic [Banks-1:0] bank_wr_en;
  logic [Banks-1:0][BankAddrW-1:0] bank_wr_addr;
  coef_t [Banks-1:0] bank_wr_data;

  always_ff @(posedge clk) begin
    if (!rst_n) write_buf <= 1'b0;
    else if (beat_in.valid && beat_in.last) write_buf <= !write_buf;
  end

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      write_place[e] = element_place(beat_in.log2_size, beat_in.index, e, WriteRows);
    end
    for (int k = 0; k < Banks; k++) begin
      bank_wr_en[k]   = 1'b0;
      bank_wr_addr[k] = '0;
      bank_wr_data[k] = '0;
      for (int e = 0; e < BeatElems; e++) begin
        if (write_place[e].bank == 4'(k)) begin
          bank_wr_en[k]   = beat_in.valid;
          bank_wr_addr[k] = {write_buf, write_place[e].addr};
          bank_wr_data[k] = data_in[e];
        end
      end
    end
  end

  // Read sequencer, started by the last beat of a block
  logic reading;
  logic read_buf;
  beat_t read_tag;
  logic [BeatIdxW-1:0] read_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading  <= 1'b0;
      read_tag <= '0;
    end else if (beat_in.valid && beat_in.last) begin
      reading <= 1'b1;
      read_buf <= write_buf;
      read_last <= BeatIdxW'(block_beats(beat_in.log2_size) - 7'd1);
      read_tag <= beat_in;
      read_tag.first <= 1'b1;
      read_tag.last <= beat_in.log2_size == 3'd2;
      read_tag.index <= '0;
    end else if (reading) begin
      reading <= read_tag.index != read_last;
      read_tag.first <= 1'b0;
      read_tag.last <= read_tag.index + BeatIdxW'(1) == read_last;
      read_tag.index <= read_tag.index + BeatIdxW'(1);
    end
  end

  place_t [Banks-1:0] read_place;
  logic [Banks-1:0][BankAddrW-1:0] bank_rd_addr;
  coef_t [Banks-1:0] bank_rd_data;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      read_place[e] = element_place(read_tag.log2_size, read_tag.index, e, !WriteRows);
    end
    for (int k = 0; k < Banks; k++) begin
      bank_rd_addr[k] = '0;
      for (int e = 0; e < BeatElems; e++) begin
        if (read_place[e].bank == 4'(k)) bank_rd_addr[k] = {read_buf, read_place[e].addr};
      end
    end
  end

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    tpz_ram_1r1w #(
        .Depth(BankDepth),
        .Width(CoefW)
    ) u_bank (
        .clk    (clk),
        .wr_en  (bank_wr_en[k]),
        .wr_addr(bank_wr_addr[k]),
        .wr_data(bank_wr_data[k]),
        .rd_en  (reading),
        .rd_addr(bank_rd_addr[k]),
        .rd_data(bank_rd_data[k])
    );
  end

  // Lane order of the read beat, straight from the banks
  beat_t read_tag_q;
  place_t [Banks-1:0] read_place_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= read_tag;
      read_tag_q.valid <= reading;
    end
    read_place_q <= read_place;
  end

  assign beat_out = read_tag_q;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) data_out[e] = bank_rd_data[read_place_q[e].bank];
  end

endmodule
