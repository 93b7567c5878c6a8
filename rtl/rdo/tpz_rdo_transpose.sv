// Turns beats of rows into beats of columns, or back, through sixteen banks of
// 64-bit words. A word holds four neighbours of one written line, so a written
// beat fills four words in four banks and a read beat takes one element from
// each of sixteen words (two from each of eight in an 8x8 block), all in
// different banks. Background blocks fill a ring of words in order and are read
// out in order when the lane lets them, while a chain block has a ring of its
// own and is read out from the cycle its last beat is in.
module tpz_rdo_transpose
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit WriteRows  = 1'b1,
    parameter bit EarlyChain = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  beat_t                 beat_in,
    input  coef_t [BeatElems-1:0] data_in,
    input  logic                  bg_reserve,
    input  logic  [          2:0] bg_reserve_log2,
    input  logic                  bg_go,
    output logic                  bg_want,
    output logic                  bg_first,
    output logic                  bg_odd,
    output logic  [          2:0] bg_log2_size,
    output logic  [  TurnAddrW:0] bg_space,
    output logic                  bg_block_room,
    output logic                  chain_issue,
    output logic                  chain_done,
    output logic  [          2:0] chain_log2_size,
    output logic                  wide_issue,
    output beat_t                 beat_out,
    output coef_t [BeatElems-1:0] data_out
);

  localparam int unsigned Banks = BeatElems;
  localparam int unsigned WordElems = 4;
  localparam int unsigned BeatWords = BeatElems / WordElems;
  localparam int unsigned WordW = WordElems * CoefW;
  localparam int unsigned BgWords = TurnBgEntries / WordElems;
  localparam int unsigned BankWords = TurnDepth / WordElems;
  localparam int unsigned WordAddrW = $clog2(BankWords);
  // A bank needs 64 words, but the wrappers keep arrays of up to 4,096 bits in
  // flops, so we ask for twice that and leave the upper half unused to get a macro.
  localparam int unsigned BankDepth = 2 * BankWords;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned BlockW = $clog2(TurnBlocks + 1);
  localparam int unsigned QueueW = $clog2(TurnBlocks);

  typedef logic [WordElems-1:0][CoefW-1:0] word_t;

  typedef struct packed {
    logic [3:0] bank;
    logic [3:0] addr;
  } place_t;

  typedef struct packed {
    logic [3:0] bank;
    logic [3:0] addr;
    logic [1:0] sub;
  } element_t;

  // Bank and word of the block that word j of a written beat goes to. A word
  // holds four neighbours of one written line. Line l, word column g sits in bank
  // {g, l[2:0]} of an 8x8 block and in bank (l + 4g) mod 16 of a larger one, so
  // a written beat and a read beat each touch a bank at most once.
  function automatic place_t word_place(input logic [2:0] log2_size,
                                        input logic [BeatIdxW-1:0] beat, input logic [1:0] column);
    place_t spot;
    case (log2_size)
      3'd3: begin
        spot.bank = {column[0], beat[1:0], column[1]};
        spot.addr = '0;
      end
      3'd4: begin
        spot.bank = beat[3:0] + {column, 2'b0};
        spot.addr = {2'b0, column};
      end
      default: begin
        if (WriteRows) begin
          spot.bank = beat[4:1] + {column, 2'b0};
          spot.addr = {beat[5], beat[0], column};
        end else begin
          spot.bank = beat[5:2] + {column, 2'b0};
          spot.addr = {beat[1], beat[0], column};
        end
      end
    endcase
    return spot;
  endfunction

  // Bank, word and position in the word of element e of a read beat
  function automatic element_t element_place(
      input logic [2:0] log2_size, input logic [BeatIdxW-1:0] beat, input logic [3:0] line);
    element_t spot;
    case (log2_size)
      3'd3: begin
        spot.bank = {beat[1], line[2:0]};
        spot.addr = '0;
        spot.sub  = {beat[0], line[3]};
      end
      3'd4: begin
        spot.bank = line + {beat[3:2], 2'b0};
        spot.addr = {2'b0, beat[3:2]};
        spot.sub  = beat[1:0];
      end
      default: begin
        if (WriteRows) begin
          spot.bank = line + {beat[5:4], 2'b0};
          spot.addr = {beat[0], beat[1], beat[5:4]};
          spot.sub  = beat[3:2];
        end else begin
          spot.bank = line + {beat[4:3], 2'b0};
          spot.addr = {beat[0], beat[5], beat[4:3]};
          spot.sub  = beat[2:1];
        end
      end
    endcase
    return spot;
  endfunction

  // Bank word of a block word, from the block's base in its ring
  function automatic logic [BankAddrW-1:0] entry(
      input logic chain, input logic [WordAddrW-1:0] base, input logic [3:0] addr);
    logic [WordAddrW:0] sum;
    sum = (WordAddrW + 1)'(base) + (WordAddrW + 1)'(addr);
    if (chain) return BankAddrW'(BgWords) + BankAddrW'(sum[3:0]);
    if (sum >= (WordAddrW + 1)'(BgWords)) sum = sum - (WordAddrW + 1)'(BgWords);
    return BankAddrW'(sum);
  endfunction

  // Base of the next block in a ring
  function automatic logic [WordAddrW-1:0] advance(
      input logic chain, input logic [WordAddrW-1:0] base, input logic [2:0] log2_size);
    logic [WordAddrW:0] sum;
    sum = (WordAddrW + 1)'(base) + (WordAddrW + 1)'(block_beats(log2_size) >> 2);
    if (chain) return WordAddrW'(sum[3:0]);
    if (sum >= (WordAddrW + 1)'(BgWords)) sum = sum - (WordAddrW + 1)'(BgWords);
    return WordAddrW'(sum);
  endfunction

  // Write side
  logic in_chain;
  logic [WordAddrW-1:0] bg_write_base;
  logic [WordAddrW-1:0] chain_write_base;
  place_t [BeatWords-1:0] write_place;
  logic [Banks-1:0] bank_wr_en;
  logic [Banks-1:0][BankAddrW-1:0] bank_wr_addr;
  word_t [Banks-1:0] bank_wr_data;

  assign in_chain = beat_in.ctx[CtxW-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg_write_base <= '0;
      chain_write_base <= '0;
    end else if (beat_in.valid && beat_in.last) begin
      if (in_chain) chain_write_base <= advance(1'b1, chain_write_base, beat_in.log2_size);
      else bg_write_base <= advance(1'b0, bg_write_base, beat_in.log2_size);
    end
  end

  always_comb begin
    for (int j = 0; j < BeatWords; j++) begin
      write_place[j] = word_place(beat_in.log2_size, beat_in.index, 2'(j));
    end
    for (int k = 0; k < Banks; k++) begin
      bank_wr_en[k]   = 1'b0;
      bank_wr_addr[k] = '0;
      bank_wr_data[k] = '0;
      for (int j = 0; j < BeatWords; j++) begin
        if (write_place[j].bank == 4'(k)) begin
          bank_wr_en[k] = beat_in.valid;
          bank_wr_addr[k] =
              entry(in_chain, in_chain ? chain_write_base : bg_write_base, write_place[j].addr);
          bank_wr_data[k] = data_in[WordElems*j+:WordElems];
        end
      end
    end
  end

  // Background blocks written and not yet read, oldest first
  beat_t bg_queue[TurnBlocks];
  logic [QueueW-1:0] queue_head;
  logic [QueueW-1:0] queue_tail;
  logic [BlockW-1:0] queue_count;
  logic bg_written;
  logic bg_pop;

  assign bg_written = beat_in.valid && beat_in.last && !in_chain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (bg_written) queue_tail <= queue_tail + QueueW'(1);
      if (bg_pop) queue_head <= queue_head + QueueW'(1);
      queue_count <= queue_count + BlockW'(bg_written) - BlockW'(bg_pop);
    end
    if (bg_written) bg_queue[queue_tail] <= beat_in;
  end

  // Chain read, started by the last beat of the block, or for a 32x32 block in
  // the first transposer by its beat 61
  logic chain_start;
  logic chain_reading;
  beat_t chain_tag;
  logic [WordAddrW-1:0] chain_read_base;

  always_comb begin
    chain_start = beat_in.valid && in_chain && beat_in.last;
    if (EarlyChain && beat_in.log2_size == 3'd5) begin
      chain_start = beat_in.valid && in_chain
          && beat_in.index == BeatIdxW'(MaxBeats - 1 - ChainEarlyRead);
    end
  end

  // Background read
  logic bg_reading;
  beat_t bg_tag;
  logic [WordAddrW-1:0] bg_read_base;
  beat_t head_tag;

  assign head_tag = bg_queue[queue_head];
  assign bg_want = bg_reading || queue_count != '0;
  assign bg_first = !bg_reading;
  assign bg_odd = bg_reading && bg_tag.index[0];
  assign bg_log2_size = bg_reading ? bg_tag.log2_size : head_tag.log2_size;
  assign bg_pop = bg_go && !bg_reading;

  // Beat read this cycle
  logic now_reading;
  logic now_chain;
  beat_t now_tag;
  logic [WordAddrW-1:0] now_base;
  logic [BeatIdxW-1:0] now_last;

  always_comb begin
    now_chain   = chain_reading || chain_start;
    now_reading = now_chain || bg_go;
    if (chain_start) begin
      now_tag = beat_in;
      now_tag.first = 1'b1;
      now_tag.index = '0;
      now_base = chain_write_base;
    end else if (chain_reading) begin
      now_tag  = chain_tag;
      now_base = chain_read_base;
    end else if (bg_reading) begin
      now_tag  = bg_tag;
      now_base = bg_read_base;
    end else begin
      now_tag = head_tag;
      now_tag.first = 1'b1;
      now_tag.index = '0;
      now_base = bg_read_base;
    end
    now_last = BeatIdxW'(block_beats(now_tag.log2_size) - 7'd1);
    now_tag.valid = now_reading;
    now_tag.last = now_tag.index == now_last;
  end

  assign chain_issue = now_chain;
  assign chain_done = now_chain && now_tag.last;
  assign chain_log2_size = now_tag.log2_size;
  assign wide_issue = now_reading && now_tag.log2_size == 3'd5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_reading <= 1'b0;
      bg_reading <= 1'b0;
      bg_read_base <= '0;
    end else begin
      if (now_chain) chain_reading <= !now_tag.last;
      if (bg_go) begin
        bg_reading <= !now_tag.last;
        if (now_tag.last) bg_read_base <= advance(1'b0, bg_read_base, now_tag.log2_size);
      end
    end
    if (now_chain) begin
      chain_tag <= now_tag;
      chain_tag.first <= 1'b0;
      chain_tag.index <= now_tag.index + BeatIdxW'(1);
      chain_read_base <= now_base;
    end
    if (bg_go) begin
      bg_tag <= now_tag;
      bg_tag.first <= 1'b0;
      bg_tag.index <= now_tag.index + BeatIdxW'(1);
    end
  end

  // Room in the background ring, taken when a block starts upstream and given
  // back when its last beat has been read
  logic [TurnAddrW:0] bg_used;
  logic [BlockW-1:0] bg_blocks;
  logic bg_release;

  assign bg_release = bg_go && now_tag.last;
  assign bg_space = (TurnAddrW + 1)'(TurnBgEntries) - bg_used;
  assign bg_block_room = bg_blocks < BlockW'(TurnBlocks);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg_used   <= '0;
      bg_blocks <= '0;
    end else begin
      bg_used <= bg_used + (bg_reserve ? (TurnAddrW + 1)'(block_beats(
          bg_reserve_log2
      )) : '0) - (bg_release ? (TurnAddrW + 1)'(block_beats(
          now_tag.log2_size
      )) : '0);
      bg_blocks <= bg_blocks + BlockW'(bg_reserve) - BlockW'(bg_release);
    end
  end

  // Banks
  element_t [BeatElems-1:0] read_place;
  logic [Banks-1:0][BankAddrW-1:0] bank_rd_addr;
  word_t [Banks-1:0] bank_rd_data;

  always_comb begin
    for (int e = 0; e < BeatElems; e++) begin
      read_place[e] = element_place(now_tag.log2_size, now_tag.index, 4'(e));
    end
    for (int k = 0; k < Banks; k++) begin
      bank_rd_addr[k] = '0;
      for (int e = 0; e < BeatElems; e++) begin
        if (read_place[e].bank == 4'(k)) begin
          bank_rd_addr[k] = entry(now_chain, now_base, read_place[e].addr);
        end
      end
    end
  end

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    tpz_ram_1r1w #(
        .Depth(BankDepth),
        .Width(WordW)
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
  // a chain read of the beat being written takes it from the write side instead
  logic  [Banks-1:0] forward_q;
  word_t [Banks-1:0] forward_data_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Banks; k++) begin
      forward_q[k] <= bank_wr_en[k] && now_reading && bank_wr_addr[k] == bank_rd_addr[k];
      forward_data_q[k] <= bank_wr_data[k];
    end
  end

  // Lane order of the read beat. Every element of a beat takes the same place
  // in its word, except in an 8x8 block, where elements e and e + 8 share a word.
  beat_t read_tag_q;
  logic [BeatElems-1:0][3:0] read_bank_q;
  logic [1:0] read_sub_q;
  logic [1:0] pair_sub_q;
  logic narrow_q;
  word_t [Banks-1:0] bank_word;
  coef_t [Banks-1:0] bank_elem;
  coef_t [Banks-1:0] pair_elem;

  always_ff @(posedge clk) begin
    if (!rst_n) read_tag_q <= '0;
    else read_tag_q <= now_tag;
    for (int e = 0; e < BeatElems; e++) read_bank_q[e] <= read_place[e].bank;
    read_sub_q <= read_place[0].sub;
    pair_sub_q <= read_place[8].sub;
    narrow_q   <= now_tag.log2_size == 3'd3;
  end

  assign beat_out = read_tag_q;

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      bank_word[k] = forward_q[k] ? forward_data_q[k] : bank_rd_data[k];
      bank_elem[k] = bank_word[k][read_sub_q];
      pair_elem[k] = bank_word[k][pair_sub_q];
    end
    for (int e = 0; e < BeatElems; e++) begin
      if (narrow_q && e >= 8) data_out[e] = pair_elem[read_bank_q[e]];
      else data_out[e] = bank_elem[read_bank_q[e]];
    end
  end

endmodule
