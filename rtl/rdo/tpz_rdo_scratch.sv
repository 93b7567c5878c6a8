// The lane's two scratch buffers and its commit port. Levels come in column
// beats and samples in row beats, and we gather each until it completes a group
// of 4x4 block words, written in one cycle. Word (bx, by) sits in bank
// (bx + by) mod 8, so a group along a row or down a column never shares a bank.
// Background, chain and 4x4 beats may interleave, so each gathers on its own.
module tpz_rdo_scratch
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The lane looks up the job's place by the tag's context
    input  beat_t                             level_beat,
    input  place_t                            level_place,
    input  coef_t             [BeatElems-1:0] level_in,
    input  beat_t                             recon_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  place_t                            recon_place,
    input  sample_t           [BeatElems-1:0] recon_in,
           tpz_commit_if.sink                 commit,
           tpz_fs_wr_if.lane                  fs_wr,
    output logic              [LoopSlotW-1:0] loop_slot,
    input  logic              [BlkReconW-1:0] loop_recon,
    input  logic              [BlkLevelW-1:0] loop_levels
);

  // Address of a block word in a buffer. Bank (bx + by) mod 8 holds 32 luma
  // words and 8 of each chroma component per buffer, so bx[3] and by name the
  // word within its bank.
  function automatic logic [ScratchAddrW-1:0] word_addr(input logic buf_sel, input comp_e comp,
                                                        input logic bx_high, input logic [3:0] by);
    logic [5:0] local_addr;
    case (comp)
      CompY:   local_addr = {1'b0, by, bx_high};
      CompCb:  local_addr = 6'd32 + 6'(by[2:0]);
      default: local_addr = 6'd40 + 6'(by[2:0]);
    endcase
    return buf_sel ? ScratchAddrW'(local_addr) + ScratchAddrW'(ScratchBufWords)
                   : ScratchAddrW'(local_addr);
  endfunction

  // A group of up to eight words, running along bx or along by
  typedef struct packed {
    logic valid;
    logic chain;
    logic short_block;
    logic [3:0] count;
    place_t place;
    logic [3:0] bx;
    logic [3:0] by;
  } group_t;

  // Groups of a beat: the words it completes, if it is the last beat of a group
  function automatic group_t beat_group(
      input logic valid, input logic chain, input logic [BeatIdxW-1:0] index,
      input logic [2:0] log2_size, input place_t job_place, input logic along_y);
    group_t group;
    logic [3:0] step;
    group.valid = 1'b0;
    group.chain = chain;
    group.short_block = log2_size == 3'd2;
    group.place = job_place;
    step = '0;
    case (log2_size)
      3'd2: begin
        group.valid = valid;
        group.count = 4'd1;
      end
      3'd3: begin
        group.valid = valid && index[0];
        group.count = 4'd2;
        step = 4'(index[1]);
      end
      3'd4: begin
        group.valid = valid && index[1:0] == 2'd3;
        group.count = 4'd4;
        step = 4'(index[3:2]);
      end
      default: begin
        group.valid = valid && index[2:0] == 3'd7;
        group.count = 4'd8;
        step = 4'(index[5:3]);
      end
    endcase
    group.bx = along_y ? job_place.x4 + step : job_place.x4;
    group.by = along_y ? job_place.y4 : job_place.y4 + step;
    return group;
  endfunction

  // Level gathering: column (u mod 4) and row v of the current group
  coef_t [1:0][3:0][31:0] level_hold;
  coef_t [3:0][3:0] level_short;
  group_t level_group_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      logic [1:0] u;
      logic [4:0] v;
      case (level_beat.log2_size)
        3'd2: begin
          u = 2'(e / 4);
          v = 5'(e % 4);
        end
        3'd3: begin
          u = {level_beat.index[0], 1'(e / 8)};
          v = 5'(e % 8);
        end
        3'd4: begin
          u = level_beat.index[1:0];
          v = 5'(e);
        end
        default: begin
          u = level_beat.index[2:1];
          v = {e[3:0], level_beat.index[0]};
        end
      endcase
      if (level_beat.valid && level_beat.log2_size == 3'd2) level_short[u][v[1:0]] <= level_in[e];
      else if (level_beat.valid) level_hold[level_beat.ctx[CtxW-1]][u][v] <= level_in[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) level_group_q <= '0;
    else begin
      level_group_q <= beat_group(
          level_beat.valid,
          level_beat.ctx[CtxW-1],
          level_beat.index,
          level_beat.log2_size,
          level_place,
          1'b1
      );
    end
  end

  // Sample gathering: row (y mod 4) and column x of the current group
  sample_t [1:0][3:0][31:0] recon_hold;
  sample_t [3:0][3:0] recon_short;
  group_t recon_group_q;

  always_ff @(posedge clk) begin
    for (int e = 0; e < BeatElems; e++) begin
      logic [1:0] y;
      logic [4:0] x;
      case (recon_beat.log2_size)
        3'd2: begin
          y = 2'(e / 4);
          x = 5'(e % 4);
        end
        3'd3: begin
          y = {recon_beat.index[0], 1'(e / 8)};
          x = 5'(e % 8);
        end
        3'd4: begin
          y = recon_beat.index[1:0];
          x = 5'(e);
        end
        default: begin
          y = recon_beat.index[2:1];
          x = {recon_beat.index[0], e[3:0]};
        end
      endcase
      if (recon_beat.valid && recon_beat.log2_size == 3'd2) recon_short[y][x[1:0]] <= recon_in[e];
      else if (recon_beat.valid) recon_hold[recon_beat.ctx[CtxW-1]][y][x] <= recon_in[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) recon_group_q <= '0;
    else begin
      recon_group_q <= beat_group(
          recon_beat.valid,
          recon_beat.ctx[CtxW-1],
          recon_beat.index,
          recon_beat.log2_size,
          recon_place,
          1'b0
      );
    end
  end

  // Group words to banks
  logic [ScratchBanks-1:0] level_wr_en;
  logic [ScratchBanks-1:0][ScratchAddrW-1:0] level_wr_addr;
  logic [ScratchBanks-1:0][BlkLevelW-1:0] level_wr_data;
  logic [ScratchBanks-1:0] recon_wr_en;
  logic [ScratchBanks-1:0][ScratchAddrW-1:0] recon_wr_addr;
  logic [ScratchBanks-1:0][BlkReconW-1:0] recon_wr_data;

  always_comb begin
    for (int k = 0; k < ScratchBanks; k++) begin
      logic [2:0] j;
      logic bx_high;
      logic [3:0] by;
      coef_t [BlkSamples-1:0] level_word;
      sample_t [BlkSamples-1:0] recon_word;

      j = 3'(k) - 3'(level_group_q.bx + level_group_q.by);
      bx_high = level_group_q.bx[3];
      by = level_group_q.by + 4'(j);
      for (int r = 0; r < 4; r++) begin
        for (int q = 0; q < 4; q++) begin
          level_word[4*r+q] = level_group_q.short_block ? level_short[q][r]
              : level_hold[level_group_q.chain][q][{j, 2'(r)}];
        end
      end
      level_wr_en[k] = level_group_q.valid && 4'(j) < level_group_q.count;
      level_wr_addr[k] =
          word_addr(level_group_q.place.buf_sel, level_group_q.place.comp, bx_high, by);
      level_wr_data[k] = level_word;

      j = 3'(k) - 3'(recon_group_q.bx + recon_group_q.by);
      bx_high = 1'((recon_group_q.bx + 4'(j)) >> 3);
      by = recon_group_q.by;
      for (int r = 0; r < 4; r++) begin
        for (int q = 0; q < 4; q++) begin
          recon_word[4*r+q] = recon_group_q.short_block ? recon_short[r][q]
              : recon_hold[recon_group_q.chain][r][{j, 2'(q)}];
        end
      end
      recon_wr_en[k] = recon_group_q.valid && 4'(j) < recon_group_q.count;
      recon_wr_addr[k] =
          word_addr(recon_group_q.place.buf_sel, recon_group_q.place.comp, bx_high, by);
      recon_wr_data[k] = recon_word;
    end
  end

  // Commit sequencer. A loop commit copies one word of the loop store, which the
  // lane reads by loop_slot in the cycle before the final store write.
  logic busy;
  logic accept;
  logic advance;
  logic active_from_loop;
  logic [LoopSlotW-1:0] active_loop_slot;
  logic active_scratch;
  comp_e active_comp;
  logic [3:0] active_x4;
  logic active_half;
  logic [7:0] word;
  logic [7:0] last_word;
  logic [3:0] column;
  logic [3:0] last_column;
  logic [3:0] read_bx;
  logic [3:0] read_by;
  logic [2:0] read_bank;
  logic read_en;

  assign commit.ready = !busy;
  assign accept = commit.valid && commit.ready;
  assign advance = busy && word != last_word;
  assign read_en = busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      word <= '0;
    end else if (accept) begin
      busy <= 1'b1;
      word <= '0;
    end else if (busy) begin
      busy <= word != last_word;
      word <= word + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      active_from_loop <= commit.commit.from_loop;
      active_loop_slot <= commit.commit.loop_slot;
      active_scratch <= commit.commit.scratch;
      active_comp <= commit.commit.comp;
      active_x4 <= commit.commit.x4;
      active_half <= commit.commit.fs_half;
      if (commit.commit.from_loop) begin
        last_column <= '0;
        last_word   <= '0;
      end else begin
        last_column <= 4'((1 << (commit.commit.log2_size - 3'd2)) - 1);
        last_word   <= 8'((1 << (2 * (commit.commit.log2_size - 3'd2))) - 1);
      end
    end
  end

  // Next read position
  logic [3:0] next_column;
  logic [3:0] next_bx;
  logic [3:0] next_by;
  logic [2:0] next_bank;
  logic [ScratchAddrW-1:0] next_addr;
  logic [ScratchBanks-1:0] next_select;

  always_comb begin
    if (accept) begin
      next_column = '0;
      next_bx = commit.commit.x4;
      next_by = commit.commit.y4;
    end else if (column == last_column) begin
      next_column = '0;
      next_bx = active_x4;
      next_by = read_by + 4'd1;
    end else begin
      next_column = column + 4'd1;
      next_bx = read_bx + 4'd1;
      next_by = read_by;
    end
    next_bank = 3'(next_bx + next_by);
    next_addr = accept ? word_addr(commit.commit.scratch, commit.commit.comp, next_bx[3], next_by) :
        word_addr(active_scratch, active_comp, next_bx[3], next_by);
    next_select = (accept || advance) ? ScratchBanks'(1) << next_bank : '0;
  end

  // The read address and bank select are registered, and the address is kept
  // once per bank, because a single copy drives all 56 RAM macros. Each copy
  // loads only when its bank is read next, so synthesis cannot merge them.
  logic [ScratchBanks-1:0][ScratchAddrW-1:0] read_addr;
  logic [ScratchBanks-1:0] read_select;

  always_ff @(posedge clk) begin
    if (!rst_n) read_select <= '0;
    else read_select <= next_select;
  end

  always_ff @(posedge clk) begin
    if (accept || busy) begin
      column <= next_column;
      read_bx <= next_bx;
      read_by <= next_by;
      read_bank <= next_bank;
    end
    for (int k = 0; k < ScratchBanks; k++) begin
      if (next_select[k]) read_addr[k] <= next_addr;
    end
  end

  // Banks
  logic [ScratchBanks-1:0][BlkLevelW-1:0] level_rd_data;
  logic [ScratchBanks-1:0][BlkReconW-1:0] recon_rd_data;

  for (genvar k = 0; k < ScratchBanks; k++) begin : g_bank
    tpz_ram_1r1w #(
        .Depth(ScratchDepth),
        .Width(BlkLevelW)
    ) u_levels (
        .clk    (clk),
        .wr_en  (level_wr_en[k]),
        .wr_addr(level_wr_addr[k]),
        .wr_data(level_wr_data[k]),
        .rd_en  (read_select[k]),
        .rd_addr(read_addr[k]),
        .rd_data(level_rd_data[k])
    );

    tpz_ram_1r1w #(
        .Depth(ScratchDepth),
        .Width(BlkReconW)
    ) u_recon (
        .clk    (clk),
        .wr_en  (recon_wr_en[k]),
        .wr_addr(recon_wr_addr[k]),
        .wr_data(recon_wr_data[k]),
        .rd_en  (read_select[k]),
        .rd_addr(read_addr[k]),
        .rd_data(recon_rd_data[k])
    );
  end

  // Final store write, one cycle after the read
  logic [2:0] read_bank_q;
  logic [FsAddrW-1:0] fs_addr_q;
  logic from_loop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fs_wr.en <= 1'b0;
      commit.done <= 1'b0;
    end else begin
      fs_wr.en <= read_en;
      commit.done <= read_en && word == last_word;
    end
    read_bank_q <= read_bank;
    from_loop_q <= active_from_loop;
    fs_wr.half  <= active_half;
    case (active_comp)
      CompY:   fs_addr_q <= FsAddrW'({read_by, read_bx});
      CompCb:  fs_addr_q <= FsAddrW'(FsCbBase) + FsAddrW'({read_by[2:0], read_bx[2:0]});
      default: fs_addr_q <= FsAddrW'(FsCrBase) + FsAddrW'({read_by[2:0], read_bx[2:0]});
    endcase
  end

  assign loop_slot    = active_loop_slot;
  assign fs_wr.addr   = fs_addr_q;
  assign fs_wr.recon  = from_loop_q ? loop_recon : recon_rd_data[read_bank_q];
  assign fs_wr.levels = from_loop_q ? loop_levels : level_rd_data[read_bank_q];

endmodule
