// Original samples of the loop path for two 8x8 CUs: the luma CU as four 4x4
// words and its Cb and Cr 4x4 blocks. A loop job of a CU that is not held takes
// the entry its queue does not use, and after every job we also load the next
// CU in z-order, so a chain of CUs finds its originals in place. Reads go
// through the lane's cache port and hold background beats back, so only chain
// beats can delay them.
module tpz_rdo_loop_orig
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic       [              1:0]                    half_ready,
    input  logic                                              take,
    input  logic                                              take_region,
    input  comp_e                                             take_comp,
    input  logic       [              3:0]                    take_x4,
    input  logic       [              3:0]                    take_y4,
    output logic                                              take_entry,
    output logic       [LoopOrigWordW-1:0]                    take_word,
    input  logic       [              1:0]                    need_valid,
    input  logic       [              1:0]                    need_entry,
    input  logic       [              1:0][LoopOrigWordW-1:0] need_word,
    output logic                                              hold,
    input  logic                                              block_reading,
    output cache_req_t                                        cache_req,
    input  sample_t    [    BeatElems-1:0]                    cache_data,
    output logic       [              1:0]                    region_busy,
    output logic                                              head_ready,
    output sample_t    [    BeatElems-1:0]                    head_orig
);

  localparam int unsigned Entries = 2;

  typedef struct packed {
    logic region;
    logic [2:0] x8;
    logic [2:0] y8;
  } cu_key_t;

  typedef struct packed {
    logic valid;
    logic entry;
    logic [LoopOrigWordW-1:0] word;
    cu_key_t key;
  } fill_t;

  // Next 8x8 CU in z-order within the CTU
  function automatic logic [6:0] z_next(input logic [2:0] x8, input logic [2:0] y8);
    logic [5:0] z;
    z = {y8[2], x8[2], y8[1], x8[1], y8[0], x8[0]};
    return {1'b0, z} + 7'd1;
  endfunction

  function automatic cu_key_t key_of_z(input logic region, input logic [5:0] z);
    cu_key_t cu;
    cu.region = region;
    cu.x8 = {z[4], z[2], z[0]};
    cu.y8 = {z[5], z[3], z[1]};
    return cu;
  endfunction

  cu_key_t [Entries-1:0] key;
  logic [Entries-1:0] held;
  logic [Entries-1:0][LoopOrigWords-1:0] have;
  sample_t [Entries-1:0][LoopOrigWords-1:0][BeatElems-1:0] store;
  cu_key_t last_key;
  logic last_valid;
  fill_t fill_q;

  // Entries the queue still reads
  logic [Entries-1:0] in_use;

  always_comb begin
    in_use = '0;
    for (int k = 0; k < 2; k++) begin
      if (need_valid[k]) in_use[need_entry[k]] = 1'b1;
    end
  end

  // Entry and word of the offered job
  cu_key_t take_key;
  logic [Entries-1:0] hit;
  logic victim;

  always_comb begin
    take_key.region = take_region;
    if (take_comp == CompY) begin
      take_key.x8 = take_x4[3:1];
      take_key.y8 = take_y4[3:1];
      take_word   = {1'b0, take_y4[0], take_x4[0]};
    end else begin
      take_key.x8 = take_x4[2:0];
      take_key.y8 = take_y4[2:0];
      take_word   = take_comp == CompCb ? LoopOrigWordW'(4) : LoopOrigWordW'(5);
    end
    for (int e = 0; e < Entries; e++) hit[e] = held[e] && key[e] == take_key;
    victim = in_use[0] || (!in_use[1] && held[0] && key[0] == last_key && last_valid);
    take_entry = hit[1] || (!hit[0] && victim);
  end

  // Load ahead: the CU after the last one taken goes into an entry that
  // neither the queue nor the last CU needs
  logic [6:0] ahead_z;
  cu_key_t ahead_key;
  logic ahead_held;
  logic ahead;
  logic ahead_entry;

  always_comb begin
    ahead_z = z_next(last_key.x8, last_key.y8);
    ahead_key = key_of_z(last_key.region, ahead_z[5:0]);
    ahead_held = (held[0] && key[0] == ahead_key) || (held[1] && key[1] == ahead_key);
    ahead_entry = in_use[0] || (held[0] && key[0] == last_key);
    ahead = !take && last_valid && !ahead_z[6] && !ahead_held && half_ready[ahead_key.region]
        && !in_use[ahead_entry] && !(held[ahead_entry] && key[ahead_entry] == last_key);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      last_valid <= 1'b0;
    end else if (take) begin
      last_valid <= 1'b1;
      if (!hit[0] && !hit[1]) held[victim] <= 1'b1;
    end else if (ahead) begin
      held[ahead_entry] <= 1'b1;
    end
    if (take) begin
      last_key <= take_key;
      if (!hit[0] && !hit[1]) key[victim] <= take_key;
    end else if (ahead) begin
      key[ahead_entry] <= ahead_key;
    end
  end

  // Next word to read: the head job's, the second job's, then the rest of the
  // entries in use and last the entry loaded ahead
  logic [Entries-1:0][LoopOrigWords-1:0] missing;
  logic want;
  fill_t pick;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int w = 0; w < LoopOrigWords; w++) begin
        missing[e][w] = held[e] && !have[e][w] && half_ready[key[e].region]
            && !(fill_q.valid && fill_q.entry == e[0] && fill_q.word == LoopOrigWordW'(w));
      end
    end
    pick = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      for (int w = LoopOrigWords - 1; w >= 0; w--) begin
        if (missing[e][w] && !in_use[e]) begin
          pick.entry = e[0];
          pick.word  = LoopOrigWordW'(w);
        end
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      for (int w = LoopOrigWords - 1; w >= 0; w--) begin
        if (missing[e][w] && in_use[e]) begin
          pick.entry = e[0];
          pick.word  = LoopOrigWordW'(w);
        end
      end
    end
    for (int k = 1; k >= 0; k--) begin
      if (need_valid[k] && missing[need_entry[k]][need_word[k]]) begin
        pick.entry = need_entry[k];
        pick.word  = need_word[k];
      end
    end
    want = |missing;
    pick.valid = want && !block_reading;
    pick.key = key[pick.entry];
  end

  assign hold = want;

  always_comb begin
    cache_req = '0;
    cache_req.valid = pick.valid;
    cache_req.region = pick.key.region;
    cache_req.log2_size = 3'd2;
    if (pick.word < LoopOrigWordW'(4)) begin
      cache_req.comp = CompY;
      cache_req.row  = {pick.key.y8, pick.word[1], 2'b00};
      cache_req.col4 = {pick.key.x8, pick.word[0]};
    end else begin
      cache_req.comp = pick.word[0] ? CompCr : CompCb;
      cache_req.row  = {1'b0, pick.key.y8, 2'b00};
      cache_req.col4 = {1'b0, pick.key.x8};
    end
  end

  // Words arrive a cycle after the read. A cache half that is being refilled
  // takes its entries' words away, because they belong to the CTU before.
  logic fill_lands;

  assign fill_lands = fill_q.valid && held[fill_q.entry] && key[fill_q.entry] == fill_q.key;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_q.valid <= 1'b0;
    else fill_q.valid <= pick.valid;
    fill_q.entry <= pick.entry;
    fill_q.word  <= pick.word;
    fill_q.key   <= pick.key;
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      logic renewed;
      renewed = (take && !hit[0] && !hit[1] && victim == e[0]) || (ahead && ahead_entry == e[0]);
      if (!rst_n || renewed || !half_ready[key[e].region]) begin
        have[e] <= '0;
      end else if (fill_lands && fill_q.entry == e[0]) begin
        have[e][fill_q.word] <= 1'b1;
      end
    end
    if (fill_lands) store[fill_q.entry][fill_q.word] <= cache_data;
  end

  // A cache half stays busy while a queued job of it has not started, because a
  // refill takes the words of its entry away
  always_comb begin
    region_busy = '0;
    for (int e = 0; e < Entries; e++) begin
      if (in_use[e]) region_busy[key[e].region] = 1'b1;
    end
  end

  // Original of the queue head, taken from the read landing this cycle if its
  // word is not in the store yet
  logic head_landing;

  assign head_landing = fill_lands && fill_q.entry == need_entry[0] && fill_q.word == need_word[0];
  assign head_ready = have[need_entry[0]][need_word[0]] || head_landing;
  assign head_orig = head_landing ? cache_data : store[need_entry[0]][need_word[0]];

endmodule
