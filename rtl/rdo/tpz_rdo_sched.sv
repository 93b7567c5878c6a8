// Block-path schedule of one lane. A chain job runs at the latency of a free
// lane: its beats pass the prediction and both transposer reads at cycles fixed
// at the accept, which we mark in a mask per transposer. Background blocks fill
// every other cycle and keep clear of the marks, and we take a chain job only
// when its own marks, ring room and contexts are free.
module tpz_rdo_sched
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                offer_valid,
    input  logic                offer_chain,
    input  logic  [        2:0] offer_log2_size,
    input  logic                offer_buf,
    input  comp_e               offer_comp,
    input  logic                take,
    output logic                offer_ok,
    output logic                chain_go,
    output ctx_t                take_ctx,
    input  logic                done,
    input  ctx_t                done_ctx,
    input  logic                pop,
    input  ctx_t                pop_ctx,
    input  logic                gen_room,
    input  logic  [        2:0] gen_log2_size,
    input  logic                gen_start,
    input  logic                gen_short,
    output logic                gen_start_ok,
    output logic                gen_short_ok,
    input  logic                turn_want,
    input  logic                turn_first,
    input  logic                turn_odd,
    input  logic  [        2:0] turn_log2_size,
    input  logic  [TurnAddrW:0] turn_space,
    input  logic                turn_block_room,
    input  logic                turn_chain,
    input  logic                turn_chain_done,
    input  logic  [        2:0] turn_chain_log2_size,
    input  logic                turn_wide,
    output logic                turn_go,
    input  logic                unturn_want,
    input  logic                unturn_odd,
    input  logic  [        2:0] unturn_log2_size,
    input  logic  [TurnAddrW:0] unturn_space,
    input  logic                unturn_block_room,
    input  logic                unturn_chain,
    input  logic                unturn_chain_done,
    input  logic  [        2:0] unturn_chain_log2_size,
    input  logic                unturn_wide,
    output logic                unturn_go,
    output logic                unturn_reserve,
    input  logic                keep_read,
    input  logic                keep_read_chain
);

  localparam int unsigned ShortSlots = 5;
  localparam int unsigned KeepW = KeepAddrW + 1;
  localparam int unsigned TurnFirstWrite = 5;
  localparam int unsigned UnturnFirstWrite = 9;

  // First read of each transposer for a chain job, in cycles after the accept.
  // The first beat is predicted two cycles after the accept and the row pass
  // takes three more, so a block of n beats is in the first transposer by n + 6
  // and in the second 10 cycles after its last column beat is read. A 32x32
  // block is read two cycles early from the first and reaches the second two
  // cycles late, its beats leaving two passes a cycle later. A 4x4 job is marked
  // where its beat meets the column pass and the row pass output.
  function automatic int turn_start(input int log2_size);
    case (log2_size)
      2: return 2;
      3: return 10;
      4: return 22;
      default: return 69;
    endcase
  endfunction

  function automatic int unturn_start(input int log2_size);
    case (log2_size)
      2: return 7;
      3: return 23;
      4: return 47;
      default: return 144;
    endcase
  endfunction

  function automatic int span(input int log2_size);
    return 1 << (2 * log2_size - 4);
  endfunction

  function automatic logic [TurnHorizon-1:0] turn_window(input int log2_size, input int guard);
    logic [TurnHorizon-1:0] window;
    for (int k = 0; k < TurnHorizon; k++) begin
      window[k] = k + guard >= turn_start(log2_size) &&
          k - guard < turn_start(log2_size) + span(log2_size);
    end
    return window;
  endfunction

  function automatic logic [UnturnHorizon-1:0] unturn_window(input int log2_size, input int guard);
    logic [UnturnHorizon-1:0] window;
    for (int k = 0; k < UnturnHorizon; k++) begin
      window[k] = k + guard >= unturn_start(log2_size) &&
          k - guard < unturn_start(log2_size) + span(log2_size);
    end
    return window;
  endfunction

  // Contexts, background in the lower half and chain in the upper. A 4x4 block
  // overtakes larger ones, so contexts come back out of order and we take the
  // lowest free one.
  logic [CtxDepth-1:0] ctx_busy;
  logic [ClassCtxW-1:0] free_ctx;
  logic class_free;
  logic take_chain;

  always_comb begin
    logic [ClassCtx-1:0] busy_half;
    busy_half  = offer_chain ? ctx_busy[CtxDepth-1:ClassCtx] : ctx_busy[ClassCtx-1:0];
    class_free = !(&busy_half);
    free_ctx   = '0;
    for (int k = ClassCtx - 1; k >= 0; k--) begin
      if (!busy_half[k]) free_ctx = ClassCtxW'(k);
    end
  end

  assign take_chain = take && offer_chain;
  assign take_ctx   = {offer_chain, free_ctx};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_busy <= '0;
    end else begin
      if (pop) ctx_busy[pop_ctx] <= 1'b0;
      if (take) ctx_busy[take_ctx] <= 1'b1;
    end
  end

  // Scratch words of the jobs in flight. A job that may finish before an
  // earlier one waits while that one writes the same buffer and component,
  // because the earlier job's words would otherwise land on top of its own.
  logic [CtxDepth-1:0] writing;
  logic ctx_buf[CtxDepth];
  comp_e ctx_comp[CtxDepth];
  logic ctx_long[CtxDepth];
  logic overtake;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= '0;
    end else begin
      if (done) writing[done_ctx] <= 1'b0;
      if (take) writing[take_ctx] <= 1'b1;
    end
    if (take) begin
      ctx_buf[take_ctx]  <= offer_buf;
      ctx_comp[take_ctx] <= offer_comp;
      ctx_long[take_ctx] <= offer_log2_size != 3'd2;
    end
  end

  always_comb begin
    overtake = 1'b0;
    for (int k = 0; k < CtxDepth; k++) begin
      if (writing[k] && ctx_buf[k] == offer_buf && ctx_comp[k] == offer_comp) begin
        if (offer_chain && k < ClassCtx) overtake = 1'b1;
        if (offer_log2_size == 3'd2 && ctx_long[k]) overtake = 1'b1;
      end
    end
  end

  // Chain marks. Bit k stands for the cycle k ahead, and *_last for the cycles
  // before. A wide beat leaves both the column pass and the inverse column pass
  // a cycle later, so the first transposer keeps two cycles clear around a mark.
  logic [TurnHorizon-1:0] turn_mask;
  logic [UnturnHorizon-1:0] unturn_mask;
  logic [TurnHorizon-1:0] turn_new;
  logic [UnturnHorizon-1:0] unturn_new;
  logic [TurnHorizon-1:0] turn_guard;
  logic [UnturnHorizon-1:0] unturn_guard;
  logic [1:0] turn_last;
  logic unturn_last;

  always_comb begin
    case (offer_log2_size)
      3'd2: begin
        turn_new = turn_window(2, 0);
        unturn_new = unturn_window(2, 0);
        turn_guard = turn_window(2, 2);
        unturn_guard = unturn_window(2, 1);
      end
      3'd3: begin
        turn_new = turn_window(3, 0);
        unturn_new = unturn_window(3, 0);
        turn_guard = turn_window(3, 2);
        unturn_guard = unturn_window(3, 1);
      end
      3'd4: begin
        turn_new = turn_window(4, 0);
        unturn_new = unturn_window(4, 0);
        turn_guard = turn_window(4, 2);
        unturn_guard = unturn_window(4, 1);
      end
      default: begin
        turn_new = turn_window(5, 0);
        unturn_new = unturn_window(5, 0);
        turn_guard = turn_window(5, 2);
        unturn_guard = unturn_window(5, 1);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_mask   <= '0;
      unturn_mask <= '0;
      turn_last   <= '0;
      unturn_last <= 1'b0;
    end else begin
      turn_mask   <= (turn_mask | (take_chain ? turn_new : '0)) >> 1;
      unturn_mask <= (unturn_mask | (take_chain ? unturn_new : '0)) >> 1;
      turn_last   <= {turn_last[0], turn_mask[0]};
      unturn_last <= unturn_mask[0];
    end
  end

  // Chain room in the transposer rings and the prediction store
  logic [TurnAddrW:0] turn_chain_used;
  logic [TurnAddrW:0] unturn_chain_used;
  logic [KeepW-1:0] keep_chain_used;
  logic [KeepW-1:0] keep_bg_used;
  logic [BeatIdxW:0] offer_beats;
  logic offer_long;
  logic [BeatIdxW:0] spacing;

  assign offer_beats = block_beats(offer_log2_size);
  assign offer_long  = offer_log2_size != 3'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_chain_used <= '0;
      unturn_chain_used <= '0;
      keep_chain_used <= '0;
      spacing <= '0;
    end else begin
      turn_chain_used <= turn_chain_used
          + (take_chain && offer_long ? (TurnAddrW + 1)'(offer_beats) : '0)
          - (turn_chain_done ? (TurnAddrW + 1)'(block_beats(
          turn_chain_log2_size
      )) : '0);
      unturn_chain_used <= unturn_chain_used
          + (take_chain && offer_long ? (TurnAddrW + 1)'(offer_beats) : '0)
          - (unturn_chain_done ? (TurnAddrW + 1)'(block_beats(
          unturn_chain_log2_size
      )) : '0);
      keep_chain_used <= keep_chain_used
          + (take_chain && offer_long ? KeepW'(offer_beats) : '0) - KeepW'(keep_read_chain);
      if (take_chain) spacing <= offer_beats;
      else if (spacing != '0) spacing <= spacing - (BeatIdxW + 1)'(1);
    end
  end

  // A chain ring has room when the count allows the block, or when every chain
  // read still marked comes before the block's first write, at TurnFirstWrite
  // cycles after the accept into the first transposer and ten cycles after its
  // first read into the second. The count alone would hold a job back until the
  // last read of the block before it, long after it needs the room.
  logic [TurnHorizon-1:0] turn_late;
  logic [UnturnHorizon-1:0] unturn_late;
  logic turn_room;
  logic unturn_room;

  always_comb begin
    case (offer_log2_size)
      3'd3: unturn_late = unturn_mask >> (turn_start(3) + UnturnFirstWrite - 1);
      3'd4: unturn_late = unturn_mask >> (turn_start(4) + UnturnFirstWrite - 1);
      default: unturn_late = unturn_mask >> (turn_start(5) + UnturnFirstWrite - 1);
    endcase
    turn_late = turn_mask >> (TurnFirstWrite - 1);
    turn_room = turn_chain_used + (TurnAddrW + 1)'(offer_beats) <= (TurnAddrW + 1)'(TurnChainEntries)
        || turn_late == '0;
    unturn_room = unturn_chain_used + (TurnAddrW + 1)'(offer_beats)
        <= (TurnAddrW + 1)'(TurnChainEntries) || unturn_late == '0;
  end

  logic chain_ok;

  assign chain_ok = spacing == '0
      && (turn_mask & turn_guard) == '0 && (unturn_mask & unturn_guard) == '0
      && (offer_long ? turn_room && unturn_room
                       && keep_chain_used + KeepW'(offer_beats) <= KeepW'(KeepChainBeats)
                     : 1'b1);

  // A chain job that can go now, which background wide beats make way for
  assign chain_go = offer_valid && offer_chain && class_free && !overtake && chain_ok;
  assign offer_ok = class_free && !overtake && (offer_chain ? chain_ok : gen_room);

  // Background prediction. A block starts once both rings have room for it,
  // and a 4x4 beat once its column and row pass slots are clear.
  logic [1:0] turn_wide_q;
  logic unturn_wide_q;
  logic [BeatIdxW:0] gen_beats;

  assign gen_beats = block_beats(gen_log2_size);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_bg_used  <= '0;
      turn_wide_q   <= '0;
      unturn_wide_q <= 1'b0;
    end else begin
      keep_bg_used <= keep_bg_used
          + (gen_start && gen_log2_size != 3'd2 ? KeepW'(gen_beats) : '0) - KeepW'(keep_read);
      turn_wide_q <= {turn_wide_q[0], turn_wide};
      unturn_wide_q <= unturn_wide;
    end
  end

  assign gen_start_ok = gen_log2_size == 3'd2
      || (turn_space >= (TurnAddrW + 1)'(gen_beats) && turn_block_room
          && keep_bg_used + KeepW'(gen_beats) <= KeepW'(KeepBgBeats));
  assign gen_short_ok = !turn_wide_q[0] && !turn_last[0] && !turn_mask[0] && !unturn_mask[4]
      && !unturn_mask[5];

  // Background column reads, kept clear of chain reads and of 4x4 beats meeting
  // the column pass output. A narrow beat waits two cycles after a wide one. A
  // wide pair does not start while a chain 4x4 job can be taken, because its
  // mark is set only at the accept and its beat would meet the pair's second.
  logic [BeatIdxW:0] turn_beats;

  assign turn_beats = block_beats(turn_log2_size);

  always_comb begin
    turn_go = 1'b0;
    if (turn_want && !turn_chain) begin
      if (turn_log2_size == 3'd5 && turn_odd) begin
        turn_go = 1'b1;
      end else begin
        turn_go = turn_last == '0 && !turn_mask[0] && !turn_mask[1]
            && (!turn_first || (unturn_space >= (TurnAddrW + 1)'(turn_beats) && unturn_block_room));
        if (turn_log2_size == 3'd5) begin
          turn_go = turn_go && !turn_mask[2] && !turn_mask[3]
              && !(chain_go && offer_log2_size == 3'd2);
        end else begin
          turn_go = turn_go && turn_wide_q == '0 && !gen_short;
        end
      end
    end
  end

  assign unturn_reserve = turn_go && turn_first;

  // 4x4 beats by the cycle a row read would meet them at the reconstruction
  logic [ShortSlots-1:0] short_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) short_slot <= '0;
    else short_slot <= {gen_short, short_slot[ShortSlots-1:1]};
  end

  always_comb begin
    unturn_go = 1'b0;
    if (unturn_want && !unturn_chain) begin
      if (unturn_log2_size == 3'd5 && unturn_odd) begin
        unturn_go = 1'b1;
      end else begin
        unturn_go = !unturn_last && !unturn_mask[0] && !unturn_mask[1];
        if (unturn_log2_size == 3'd5) begin
          unturn_go = unturn_go && !unturn_mask[2] && !short_slot[1] && !short_slot[2];
        end else begin
          unturn_go = unturn_go && !unturn_wide_q && !short_slot[0];
        end
      end
    end
  end

endmodule
