// Turns beats of rows into beats of columns, or back, through sixteen banks.
// Element (a, c) of a block (row a, column c) sits in a bank chosen so that the
// sixteen elements of a row beat and of a column beat always fall in different
// banks, for every block size from 8x8 up. The first read of a block goes out in
// the cycle its last beat is written, with that beat forwarded around the banks,
// and the two buffers let the next block come in meanwhile.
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

  // Read sequencer, started by the last beat of a block in the same cycle
  logic start;
  logic reading;
  logic read_buf;
  beat_t read_tag;
  logic [BeatIdxW-1:0] read_last;
  logic now_reading;
  logic now_buf;
  beat_t now_tag;
  logic [BeatIdxW-1:0] now_last;

  assign start = beat_in.valid && beat_in.last;

  always_comb begin
    now_reading = reading;
    now_buf = read_buf;
    now_tag = read_tag;
    now_last = read_last;
    if (start) begin
      now_reading = 1'b1;
      now_buf = write_buf;
      now_tag = beat_in;
      now_tag.first = 1'b1;
      now_tag.last = 1'b0;
      now_tag.index = '0;
      now_last = BeatIdxW'(block_beats(beat_in.log2_size) - 7'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading  <= 1'b0;
      read_tag <= '0;
    end else begin
      reading <= now_reading && now_tag.index != now_last;
      read_tag <= now_tag;
      read_tag.first <= 1'b0;
      read_tag.last <= now_tag.index + BeatIdxW'(1) == now_last;
      read_tag.index <= now_tag.index + BeatIdxW'(1);
    end
    read_buf  <= now_buf;
    read_last <= now_last;
  end

  place_t [Banks-1:0] read_place;
  logic [Banks-1:0][BankAddrW-1:0] bank_rd_addr;
  coef_t [Banks-1:0] bank_rd_data;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      read_place[e] = element_place(now_tag.log2_size, now_tag.index, e, !WriteRows);
    end
    for (int k = 0; k < Banks; k++) begin
      bank_rd_addr[k] = '0;
      for (int e = 0; e < BeatElems; e++) begin
        if (read_place[e].bank == 4'(k)) bank_rd_addr[k] = {now_buf, read_place[e].addr};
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
        .rd_en  (now_reading),
        .rd_addr(bank_rd_addr[k]),
        .rd_data(bank_rd_data[k])
    );
  end

  // The banks return the old word for an address written in the same cycle, so
  // the first read of a block takes the last beat from the write side instead.
  logic [Banks-1:0] forward_q;
  coef_t [Banks-1:0] forward_data_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Banks; k++) begin
      forward_q[k] <= bank_wr_en[k] && now_reading && bank_wr_addr[k] == bank_rd_addr[k];
      forward_data_q[k] <= bank_wr_data[k];
    end
  end

  // Lane order of the read beat
  beat_t read_tag_q;
  place_t [Banks-1:0] read_place_q;
  coef_t [Banks-1:0] bank_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= now_tag;
      read_tag_q.valid <= now_reading;
    end
    read_place_q <= read_place;
  end

  assign beat_out = read_tag_q;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      bank_data[k] = forward_q[k] ? forward_data_q[k] : bank_rd_data[k];
    end
    for (int e = 0; e < BeatElems; e++) data_out[e] = bank_data[read_place_q[e].bank];
  end

endmodule
