// Syntax packet builder.
// A small prefetch queue reads the decision list ahead while the sequencer turns each entry
// into one beat: a CU record with MPM-coded luma modes or a transform-tree record, which for a
// coded leaf is followed by the residual records and their level beats from the final store.
// The statistics beat and the trailer close the packet. Store data and MPM codes join the beat
// one cycle after the sequencer issues it.
module tpz_out_syn
  import tpz_pkg::*;
#(
    localparam int unsigned PrefetchDepth = 4,
    localparam int unsigned BeatDepth = 4,
    localparam int unsigned CreditW = $clog2(PrefetchDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // CTU control. left_avail is sampled with start, the rest is held from the next cycle on.
    input  logic               start,
    input  logic               left_avail,
    input  logic               finish,
    input  logic [DlAddrW-1:0] dl_count,
    input  logic [StreamW-1:0] header,
    input  logic [StreamW-1:0] stats,
    input  logic [StreamW-1:0] trailer,
    input  logic [ TuserW-1:0] user,
    input  logic               pic_end,
    output logic               done,

    // Final store reads
    output logic                      dl_en,
    output logic      [  DlAddrW-1:0] dl_addr,
    input  dl_entry_t                 dl_rdata,
    output logic                      level_en,
    output logic      [  FsAddrW-1:0] level_addr,
    input  logic      [BlkLevelW-1:0] level_rdata,

    // Syntax stream
    output logic [StreamW-1:0] tdata,
    output logic               tvalid,
    input  logic               tready,
    output logic               tlast,
    output logic [ TuserW-1:0] tuser,
    output logic               pic_end_sent
);

  typedef enum logic [2:0] {
    SynIdle,
    SynHeader,
    SynEntry,
    SynResidual,
    SynLevel,
    SynStats,
    SynTrailer,
    SynDone
  } syn_state_e;

  syn_state_e state;
  syn_state_e state_next;

  // Decision list prefetch
  logic [DlAddrW-1:0] fetch_addr;
  logic [CreditW-1:0] fetch_credit;
  logic fetch_active;
  logic fetch_now;
  logic entry_valid_q;
  logic entry_empty;
  logic entry_pop;
  dl_entry_t entry;
  logic [DlAddrW-1:0] entries_left;

  // Residual walk
  logic [2:0] res_todo;
  logic [3:0] tb_x4;
  logic [3:0] tb_y4;
  logic [2:0] tb_log2;
  comp_e blk_comp;
  logic [3:0] blk_col;
  logic [3:0] blk_row;
  logic [2:0] blk_last_col;
  logic [4:0] blk_last_row;
  logic [2:0] level_col;
  logic [4:0] level_row;
  logic level_block_end;
  logic [3:0] level_bx;
  logic [3:0] level_by;

  comp_e res_comp;
  logic [2:0] res_log2;
  logic [3:0] res_col;
  logic [3:0] res_row;
  logic [2:0] entry_res;
  logic entry_leaf;
  logic entry_cbf_cb;
  logic entry_cbf_cr;
  logic node8_cbf_cb;
  logic node8_cbf_cr;

  // Beat issue
  logic credit_ok;
  logic issue;
  logic issue_cu;
  logic issue_level;
  logic issue_last;
  logic [StreamW-1:0] issue_word;

  logic beat_valid_q;
  logic beat_cu_q;
  logic beat_level_q;
  logic beat_last_q;
  logic beat_pic_end_q;
  logic [TuserW-1:0] beat_user_q;
  logic [1:0] beat_row_q;
  logic [StreamW-1:0] beat_word_q;
  logic [3:0][5:0] pu_code;
  logic [StreamW-1:0] push_word;

  assign fetch_active = state != SynIdle && state != SynDone;
  assign fetch_now = fetch_active && fetch_credit != '0 && fetch_addr != dl_count;

  assign dl_en = fetch_now;
  assign dl_addr = fetch_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_addr    <= '0;
      fetch_credit  <= CreditW'(PrefetchDepth);
      entry_valid_q <= 1'b0;
    end else begin
      if (start) fetch_addr <= '0;
      else if (fetch_now) fetch_addr <= fetch_addr + 1'b1;
      fetch_credit  <= fetch_credit - CreditW'(fetch_now) + CreditW'(entry_pop);
      entry_valid_q <= fetch_now;
    end
  end

  tpz_fifo #(
      .Width($bits(dl_entry_t)),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (entry_valid_q),
      .push_data(dl_rdata),
      .pop      (entry_pop),
      .head     (entry),
      .empty    (entry_empty),
      // The prefetch credit keeps this FIFO from filling, so its full flag is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .full     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Residual blocks of the head entry
  // The split flag of a forced split is not coded and reads 0, so a leaf is told by its
  // coded cbf_luma. The chroma of four 4x4 leaves was flagged at their 8x8 node, which is
  // the latest 8x8 node record when the fourth leaf arrives.
  assign entry_leaf = entry.cbf_luma_coded;
  assign entry_cbf_cb = entry.log2_size == 3'd2 ? node8_cbf_cb : entry.cbf_cb;
  assign entry_cbf_cr = entry.log2_size == 3'd2 ? node8_cbf_cr : entry.cbf_cr;
  assign entry_res = {
    entry_leaf && entry.chroma_here && entry_cbf_cr,
    entry_leaf && entry.chroma_here && entry_cbf_cb,
    entry_leaf && entry.cbf_luma
  };

  // Chroma of a 4x4 luma split sits at the parent position, which the halved x4 and y4 give
  always_comb begin
    if (res_todo[0]) begin
      res_comp = CompY;
      res_log2 = tb_log2;
      res_col  = tb_x4;
      res_row  = tb_y4;
    end else begin
      res_comp = res_todo[1] ? CompCb : CompCr;
      res_log2 = tb_log2 == 3'd2 ? 3'd2 : tb_log2 - 3'd1;
      res_col  = {1'b0, tb_x4[3:1]};
      res_row  = {1'b0, tb_y4[3:1]};
    end
  end

  // Level addresses, one 4x4 block row per beat
  assign level_bx = blk_col + 4'(level_col);
  assign level_by = blk_row + 4'(level_row[4:2]);
  assign level_block_end = level_col == blk_last_col && level_row == blk_last_row;

  always_comb begin
    case (blk_comp)
      CompY:   level_addr = FsAddrW'({level_by, level_bx});
      CompCb:  level_addr = FsAddrW'(FsCbBase) + FsAddrW'({level_by[2:0], level_bx[2:0]});
      CompCr:  level_addr = FsAddrW'(FsCrBase) + FsAddrW'({level_by[2:0], level_bx[2:0]});
      default: level_addr = FsAddrW'({level_by, level_bx});
    endcase
  end

  // Sequencer
  always_comb begin
    state_next  = state;
    issue       = 1'b0;
    issue_cu    = 1'b0;
    issue_level = 1'b0;
    issue_last  = 1'b0;
    issue_word  = '0;
    entry_pop   = 1'b0;

    case (state)
      SynIdle: begin
        if (start) state_next = SynHeader;
      end

      SynHeader: begin
        issue_word = header;
        if (credit_ok) begin
          issue      = 1'b1;
          state_next = dl_count == '0 ? SynStats : SynEntry;
        end
      end

      SynEntry: begin
        if (entry.kind == DlCu) begin
          issue_word = {
            RecCu,
            entry.x4[3:1],
            entry.y4[3:1],
            2'(entry.log2_size - 3'd3),
            entry.split_count,
            entry.split_bits,
            entry.part_nxn,
            entry.chroma_idx,
            41'd0
          };
        end else begin
          issue_word = {
            RecTt,
            entry.x4,
            entry.y4,
            entry.log2_size,
            entry.trafo_depth,
            entry.split_tu_coded,
            entry.split_tu,
            entry.cbf_cb_coded,
            entry.cbf_cb,
            entry.cbf_cr_coded,
            entry.cbf_cr,
            entry.cbf_luma_coded,
            entry.cbf_luma,
            38'd0
          };
        end
        if (credit_ok && !entry_empty) begin
          issue     = 1'b1;
          issue_cu  = entry.kind == DlCu;
          entry_pop = 1'b1;
          if (entry.kind == DlTt && entry_res != '0) state_next = SynResidual;
          else if (entries_left == DlAddrW'(1'b1)) state_next = SynStats;
        end
      end

      SynResidual: begin
        issue_word = {RecRes, res_comp, res_log2, res_col, res_row, 47'd0};
        if (credit_ok) begin
          issue      = 1'b1;
          state_next = SynLevel;
        end
      end

      SynLevel: begin
        if (credit_ok) begin
          issue       = 1'b1;
          issue_level = 1'b1;
          if (level_block_end) begin
            if (res_todo != '0) state_next = SynResidual;
            else if (entries_left == '0) state_next = SynStats;
            else state_next = SynEntry;
          end
        end
      end

      SynStats: begin
        issue_word = stats;
        if (credit_ok) begin
          issue      = 1'b1;
          state_next = SynTrailer;
        end
      end

      SynTrailer: begin
        issue_word = trailer;
        if (credit_ok) begin
          issue      = 1'b1;
          issue_last = 1'b1;
          state_next = SynDone;
        end
      end

      SynDone: begin
        if (finish) state_next = SynIdle;
      end

      default: state_next = SynIdle;
    endcase
  end

  assign level_en = issue_level;
  assign done = state == SynDone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= SynIdle;
      entries_left <= '0;
      res_todo     <= '0;
      level_col    <= '0;
      level_row    <= '0;
    end else begin
      state <= state_next;

      if (state == SynHeader) entries_left <= dl_count;
      else if (entry_pop) entries_left <= entries_left - 1'b1;

      if (entry_pop && entry.kind == DlTt) res_todo <= entry_res;
      else if (state == SynResidual && issue) res_todo <= res_todo & (res_todo - 3'd1);

      if (state == SynResidual && issue) begin
        level_col <= '0;
        level_row <= '0;
      end else if (issue_level) begin
        if (level_col == blk_last_col) begin
          level_col <= '0;
          level_row <= level_row + 1'b1;
        end else begin
          level_col <= level_col + 1'b1;
        end
      end
    end
  end

  // Transform block geometry, latched with the record that announces it
  always_ff @(posedge clk) begin
    if (entry_pop && entry.kind == DlTt && entry.log2_size == 3'd3) begin
      node8_cbf_cb <= entry.cbf_cb;
      node8_cbf_cr <= entry.cbf_cr;
    end
    if (entry_pop && entry.kind == DlTt) begin
      tb_x4   <= entry.x4;
      tb_y4   <= entry.y4;
      tb_log2 <= entry.log2_size;
    end
    if (state == SynResidual && issue) begin
      blk_comp     <= res_comp;
      blk_col      <= res_col;
      blk_row      <= res_row;
      blk_last_col <= 3'((5'd1 << (res_log2 - 3'd2)) - 5'd1);
      blk_last_row <= 5'((6'd1 << res_log2) - 6'd1);
    end
  end

  // MPM coding of CU records
  tpz_out_mpm u_mpm (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctu_start (start),
      .left_avail(left_avail),
      .cu_issue  (issue_cu),
      .x4        (entry.x4),
      .y4        (entry.y4),
      .log2_size (entry.log2_size),
      .part_nxn  (entry.part_nxn),
      .luma_mode (entry.luma_mode),
      .pu_code   (pu_code)
  );

  // Beat assembly, one cycle after the issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      beat_cu_q      <= issue_cu;
      beat_level_q   <= issue_level;
      beat_last_q    <= issue_last;
      beat_pic_end_q <= issue_last && pic_end;
      beat_user_q    <= user;
      beat_row_q     <= level_row[1:0];
      beat_word_q    <= issue_word;
    end
  end

  always_comb begin
    push_word = beat_word_q;
    if (beat_level_q) push_word = level_rdata[{beat_row_q, 6'd0}+:StreamW];
    else if (beat_cu_q) push_word[40:17] = {pu_code[0], pu_code[1], pu_code[2], pu_code[3]};
  end

  tpz_out_port #(
      .Depth(BeatDepth)
  ) u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .credit_ok   (credit_ok),
      .push        (beat_valid_q),
      .push_data   (push_word),
      .push_last   (beat_last_q),
      .push_user   (beat_user_q),
      .push_pic_end(beat_pic_end_q),
      .tdata       (tdata),
      .tvalid      (tvalid),
      .tready      (tready),
      .tlast       (tlast),
      .tuser       (tuser),
      .pic_end_sent(pic_end_sent)
  );

endmodule
