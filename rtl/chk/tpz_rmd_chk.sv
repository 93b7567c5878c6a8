// Assertions for tpz_rmd
module tpz_rmd_chk
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
#(
    // Longest CTU at the largest settings (all five depths, ten candidates) with margin
    parameter int unsigned CtuBound = 16000
) (
    input logic clk,
    input logic rst_n,

    input logic      in_valid,
    input logic      in_ready,
    input ctu_desc_t in_desc,
    input pre_res_t  in_pre,

    input logic      out_valid,
    input logic      out_ready,
    input ctu_desc_t out_desc,
    input pre_res_t  out_pre,
    input logic      out_half,

    input logic                src_en,
    input logic [SrcAddrW-1:0] src_addr,

    input logic                 cand_en,
    input logic                 cand_half,
    input logic                 cand_release,
    input logic    [PuIdxW-1:0] cand_pu,
    input narrow_e              cand_narrow,

    input logic               store_wr_en,
    input logic  [PuIdxW-1:0] store_wr_pu,
    input cand_t              store_wr_entry,
    input logic               wr_half,
    input logic  [       1:0] half_busy,

    input logic                    rough_split,
    input logic                    narrow_busy,
    input logic                    narrow_from_leaf,
    input logic                    narrow_from_up,
    input logic                    narrow_tie,
    input logic                    choice_wr_en,
    input logic    [NarrowPuW-1:0] choice_wr_pu,
    input narrow_e                 choice_wr_value,

    input logic ctx_valid,
    input logic ctx_take,

    input logic pred_valid,
    // Only the mode, beat, size and third of a candidate are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input cand_tag_t pred_tag,
    input logic orig_wr_en,
    input logic [BeatW+1:0] orig_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Line positions of the predictor's lanes, whose slots cut nine-sample windows
    input logic                  line_pos_valid,
    input logic                  line_upper_unused,
    input logic [Lanes-1:0][7:0] line_pos,

    input logic       satd_fast,
    input logic       satd_slow,
    input logic [5:0] totals_count,

    input logic                 flight_count_max,
    input logic                 tail_issue,
    input mode_t                tail_mode,
    input logic  [NumModes-1:0] pu_mask
);

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_desc
  ) && $stable(
      in_pre
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ) && $stable(
      out_pre
  ) && $stable(
      out_half
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, in_ready, src_en}));

  a_ctx_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_take |-> ctx_valid);

  // Read ports
  a_src_range :
  assert property (@(posedge clk) disable iff (!rst_n) src_en |-> src_addr < SrcAddrW'(SrcWords));

  a_cand_range :
  assert property (@(posedge clk) disable iff (!rst_n) cand_en |-> cand_pu < PuIdxW'(NumPus));

  // Candidates sent to the predictor
  a_issue_mode :
  assert property (@(posedge clk) disable iff (!rst_n) pred_valid |-> pred_tag.mode < 6'(NumModes));

  a_issue_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pred_valid |-> 6'(pred_tag.beat) < beats_of(
      pred_tag.log2_size
  ));

  // The gather must never write the original beats of the block being scored
  a_orig_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_valid && orig_wr_en |-> orig_wr_addr[BeatW+1:BeatW] != pred_tag.third);

  // The eight lanes of a predictor slot reach at most eight neighbouring line
  // samples. The upper lanes of a 4x4 beat without a pair are discarded.
  logic [3:0] slot_in_window;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [7:0] low;
      logic [7:0] high;
      low  = line_pos[8*slot];
      high = line_pos[8*slot];
      for (int lane = 8 * slot; lane < 8 * slot + 8; lane++) begin
        if (line_pos[lane] < low) low = line_pos[lane];
        if (line_pos[lane] > high) high = line_pos[lane];
      end
      slot_in_window[slot] = high - low <= 8'd7 || (line_upper_unused && slot >= 2);
    end
  end

  a_line_window :
  assert property (@(posedge clk) disable iff (!rst_n) line_pos_valid |-> &slot_in_window);

  // 4x4 results overtake larger ones, so the two SATD outputs must never meet
  a_satd_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(satd_fast && satd_slow));

  // Two PUs of at most ten candidates fit the queue of totals
  a_totals_room :
  assert property (@(posedge clk) disable iff (!rst_n) totals_count <= 6'(2 * MaxRmdCands));

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) !flight_count_max);

  // The tail of a list is a mode the list does not hold yet
  a_tail_new :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_issue |-> tail_mode < 6'(NumModes) && !pu_mask[tail_mode]);

  // Candidate store entries
  a_store_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_wr_en |-> store_wr_pu < PuIdxW'(NumPus));

  a_store_count :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_en |-> store_wr_entry.count != '0);

  a_store_modes :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_wr_en |-> store_wr_entry.mode[0] < 6'(NumModes)
        && (store_wr_entry.count < 2'd2 || (store_wr_entry.mode[1] < 6'(NumModes)
            && store_wr_entry.mode[1] != store_wr_entry.mode[0]))
        && (store_wr_entry.count < 2'd3 || (store_wr_entry.mode[2] < 6'(NumModes)
            && store_wr_entry.mode[2] != store_wr_entry.mode[0]
            && store_wr_entry.mode[2] != store_wr_entry.mode[1])));

  // PUs are written once per CTU, and only PUs of depths 0 to 3 have children
  logic [NumPus-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (in_valid && in_ready) written <= '0;
    else if (store_wr_en) written[store_wr_pu] <= 1'b1;
  end

  a_store_once :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_en |-> !written[store_wr_pu]);

  // Candidate store halves
  a_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_en |-> !half_busy[wr_half]);

  a_handover_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !half_busy[out_half]);

  a_release_busy_half :
  assert property (@(posedge clk) disable iff (!rst_n) cand_release |-> half_busy[cand_half]);

  a_read_handed_half :
  assert property (@(posedge clk) disable iff (!rst_n) cand_en |-> half_busy[cand_half]);

  // Rough split choices: written into the CTU's own half while it is
  // ranked, once per CU, and only for a CU whose four children were ranked
  logic [NarrowPus-1:0] chosen;
  logic [3:0] children_ranked;

  always_ff @(posedge clk) begin
    if (!rst_n) chosen <= '0;
    else if (in_valid && in_ready) chosen <= '0;
    else if (choice_wr_en) chosen[choice_wr_pu] <= 1'b1;
  end

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      logic [PuIdxW-1:0] pu;
      logic [PuIdxW-1:0] child;
      pu = PuIdxW'(choice_wr_pu);
      if (pu == '0) child = PuIdxW'(1 + j);
      else if (pu < PuIdxW'(5)) child = PuIdxW'(5 + j) + ((pu - PuIdxW'(1)) << 2);
      else child = PuIdxW'(21 + j) + ((pu - PuIdxW'(5)) << 2);
      children_ranked[j] = written[child];
    end
  end

  c_choice_split :
  cover property (@(posedge clk) choice_wr_en && choice_wr_value == NarrowSplit);
  c_choice_unsplit :
  cover property (@(posedge clk) choice_wr_en && choice_wr_value == NarrowUnsplit);
  c_choice_on_margin :
  cover property (@(posedge clk) narrow_tie);

  a_choice_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    choice_wr_en |-> choice_wr_pu < NarrowPuW'(NarrowPus) && choice_wr_value inside {
      NarrowNone, NarrowUnsplit, NarrowSplit});

  a_choice_rough_split :
  assert property (@(posedge clk) disable iff (!rst_n) choice_wr_en |-> rough_split);

  a_choice_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) choice_wr_en |-> !half_busy[wr_half]);

  a_choice_once :
  assert property (@(posedge clk) disable iff (!rst_n) choice_wr_en |-> !chosen[choice_wr_pu]);

  a_choice_children :
  assert property (@(posedge clk) disable iff (!rst_n)
    choice_wr_en |-> written[PuIdxW'(choice_wr_pu)] && &children_ranked);

  a_choice_before_handover :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !choice_wr_en && !narrow_busy);

  // Every CU of depths 0 to 2 that was ranked with its four children is
  // narrowed, and has its choice by the hand-over
  logic [NarrowPus-1:0] narrowed;

  always_comb begin
    for (int pu = 0; pu < NarrowPus; pu++) begin
      logic [PuIdxW-1:0] first_child;
      first_child = PuIdxW'(4 * pu + 1);
      narrowed[pu] = written[pu] && written[first_child] && written[first_child+1]
          && written[first_child+2] && written[first_child+3];
    end
  end

  a_choice_complete :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && rough_split |-> chosen == narrowed);

  // One CU is decided per cycle, by a fourth leaf or by a climbing T
  a_narrow_one_node :
  assert property (@(posedge clk) disable iff (!rst_n) !(narrow_from_leaf && narrow_from_up));

  // Reads of a half return a choice only for CUs of depths 0 to 2 of a CTU
  // with ROUGH_SPLIT set
  logic [1:0] half_rough;

  always_ff @(posedge clk) begin
    if (!rst_n) half_rough <= '0;
    else if (out_valid && out_ready) half_rough[out_half] <= rough_split;
  end

  a_narrow_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cand_narrow
  ) && cand_narrow inside {NarrowNone, NarrowUnsplit, NarrowSplit});

  a_narrow_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_en && (!half_rough[cand_half] || cand_pu >= PuIdxW'(NarrowPus)) |=> cand_narrow == NarrowNone);

  // Progress: accept to handover within the bound of the largest settings
  logic busy;
  logic [15:0] cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      cycles <= '0;
    end else if (in_valid && in_ready) begin
      busy   <= 1'b1;
      cycles <= '0;
    end else if (out_valid) begin
      busy <= 1'b0;
    end else if (busy) begin
      cycles <= cycles + 16'd1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> cycles < 16'(CtuBound));

endmodule
