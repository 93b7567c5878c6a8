// Protocol and invariant checks for tpz_rdo
module tpz_rdo_chk
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ctu_valid,
    input logic                                   ctu_ready,
    input ctu_desc_t                              ctu_desc,
    input logic                                   src_en,
    input slot_t                                  src_slot,
    input logic      [SrcAddrW-1:0]               src_addr,
    input logic                                   release_valid,
    input slot_t                                  release_slot,
    input logic      [NumLanes-1:0]               job_valid,
    input logic      [NumLanes-1:0]               job_ready,
    input job_t      [NumLanes-1:0]               job,
    input logic      [NumLanes-1:0]               result_valid,
    input logic      [NumLanes-1:0]               result_ready,
    input result_t   [NumLanes-1:0]               result,
    input logic      [NumLanes-1:0]               commit_valid,
    input logic      [NumLanes-1:0]               commit_ready,
    input commit_t   [NumLanes-1:0]               commit,
    input logic      [NumLanes-1:0]               commit_done,
    input logic      [NumLanes-1:0]               fs_en,
    input logic      [NumLanes-1:0]               fs_half,
    input logic      [NumLanes-1:0]               block_take,
    input ctx_t      [NumLanes-1:0]               block_ctx,
    input logic      [NumLanes-1:0]               first_beat,
    input ctx_t      [NumLanes-1:0]               first_ctx,
    input logic      [NumLanes-1:0]               block_done,
    input ctx_t      [NumLanes-1:0]               done_ctx,
    input logic      [NumLanes-1:0]               turn_chain,
    input logic      [NumLanes-1:0]               turn_bg,
    input logic      [NumLanes-1:0]               turn_mark,
    input logic      [NumLanes-1:0]               unturn_chain,
    input logic      [NumLanes-1:0]               unturn_bg,
    input logic      [NumLanes-1:0]               unturn_mark,
    input logic      [NumLanes-1:0]               loop_first_beat,
    input logic      [NumLanes-1:0]               loop_done,
    input logic      [NumLanes-1:0]               loop_take,
    input logic      [NumLanes-1:0][LoopCtxW-1:0] loop_take_ctx,
    input logic      [NumLanes-1:0]               loop_held,
    input logic      [NumLanes-1:0]               loop_start,
    input logic      [NumLanes-1:0][LoopCtxW-1:0] loop_start_ctx,
    input logic      [NumLanes-1:0]               read_clash
);

  localparam int unsigned CountW = $clog2(CtxDepth + 1);
  localparam int unsigned NumIds = 1 << JobIdW;
  localparam int unsigned CommitDepth = 4;
  localparam int unsigned LoopPtrW = $clog2(LoopCtxDepth);

  logic ctu_take;
  logic [NumLanes-1:0] job_take;
  logic [NumLanes-1:0] result_take;
  logic [NumLanes-1:0] commit_take;
  logic [31:0] now;

  assign ctu_take = ctu_valid && ctu_ready;
  assign job_take = job_valid & job_ready;
  assign result_take = result_valid & result_ready;
  assign commit_take = commit_valid & commit_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 32'd1;
  end

  function automatic int lane_latency(input logic [2:0] log2_size);
    case (log2_size)
      3'd2: return LaneLatency4x4;
      3'd3: return LaneLatency8x8;
      3'd4: return LaneLatency16x16;
      default: return LaneLatency32x32;
    endcase
  endfunction

  // Beats of a block, and the cycle after the accept of a chain job at which
  // it is first read from each transposer (for a 4x4 job, where its beat meets
  // the column and row pass outputs)
  function automatic logic [31:0] beats_of(input logic [2:0] log2_size);
    return 32'(block_beats(log2_size));
  endfunction

  function automatic logic [31:0] turn_read(input logic [2:0] log2_size);
    case (log2_size)
      3'd2: return 32'd2;
      3'd3: return 32'd10;
      3'd4: return 32'd22;
      default: return 32'd69;
    endcase
  endfunction

  function automatic logic [31:0] unturn_read(input logic [2:0] log2_size);
    case (log2_size)
      3'd2: return 32'd7;
      3'd3: return 32'd23;
      3'd4: return 32'd47;
      default: return 32'd144;
    endcase
  endfunction

  // verilog_format: off
  // CTU start and slot handshakes
  a_ctu_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({ctu_valid, ctu_ready}));
  a_ctu_hold: assert property (@(posedge clk) disable iff (!rst_n)
      ctu_valid && !ctu_ready |=> ctu_valid && $stable(ctu_desc));
  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({release_valid, src_en, fs_en, job_ready, commit_ready, commit_done}));
  // verilog_format: on

  // Source slot held and cache halves filled, kept below
  logic held;
  slot_t held_slot;
  logic fill_half;
  logic [1:0] filled;

  // Loop jobs by lane and context: take and start cycles, the owner of every
  // loop slot, and the source context of each spliced unit
  logic [31:0] loop_take_at[NumLanes][LoopCtxDepth];
  logic [31:0] loop_start_at[NumLanes][LoopCtxDepth];
  logic [LoopCtxW-1:0] slot_owner[NumLanes][LoopSlots];
  logic [LoopUnits-1:0] loop_splice_take[NumLanes][LoopCtxDepth];
  logic [LoopUnits-1:0] loop_splice_lane[NumLanes][LoopCtxDepth];
  logic [LoopUnits-1:0][LoopCtxW-1:0] loop_source[NumLanes][LoopCtxDepth];
  logic loop_held_at_take[NumLanes][LoopCtxDepth];
  logic [NumLanes-1:0][31:0] last_start_at;
  logic [NumLanes-1:0][31:0] turn_bound;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (loop_take[lane]) begin
        loop_take_at[lane][loop_take_ctx[lane]] <= now;
        loop_held_at_take[lane][loop_take_ctx[lane]] <= loop_held[lane];
        slot_owner[lane][job[lane].loop_slot] <= loop_take_ctx[lane];
        for (int u = 0; u < LoopUnits; u++) begin
          loop_splice_take[lane][loop_take_ctx[lane]][u] <= job[lane].splice[u].take
              && job[lane].comp == CompY;
          loop_splice_lane[lane][loop_take_ctx[lane]][u] <= job[lane].splice[u].lane;
          loop_source[lane][loop_take_ctx[lane]][u]
              <= slot_owner[job[lane].splice[u].lane][job[lane].splice[u].slot];
        end
      end
      if (loop_start[lane]) begin
        loop_start_at[lane][loop_start_ctx[lane]] <= now;
        last_start_at[lane] <= now;
      end
    end
  end

  // A loop job whose original is in the loop path's store when it is taken
  // starts once it is two cycles old, one cycle after the loop job its lane
  // started before it, or LaneLoopTurn cycles after the latest job it splices
  // from, whichever comes last, whatever blocks the lanes predict
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [LoopCtxW-1:0] ctx;
      ctx = loop_start_ctx[lane];
      turn_bound[lane] = loop_take_at[lane][ctx] + 32'd2;
      if (last_start_at[lane] + 32'd1 > turn_bound[lane])
        turn_bound[lane] = last_start_at[lane] + 32'd1;
      for (int u = 0; u < LoopUnits; u++) begin
        logic [31:0] due;
        due = loop_start_at[loop_splice_lane[lane][ctx][u]][loop_source[lane][ctx][u]]
            + 32'(LaneLoopTurn);
        if (loop_splice_take[lane][ctx][u] && due > turn_bound[lane]) turn_bound[lane] = due;
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [NumIds-1:0] outstanding;
    logic [CountW-1:0] in_flight;
    logic [2:0] ctx_size[CtxDepth];
    logic ctx_chain[CtxDepth];
    logic [31:0] first_at[CtxDepth];
    logic [CountW-1:0] blocks_open;
    logic [31:0] loop_first_at[LoopCtxDepth];
    logic [LoopPtrW-1:0] loop_first_ptr;
    logic [LoopPtrW-1:0] loop_done_ptr;
    logic [NumIds-1:0] chain_id;
    logic [CountW-1:0] chains_open;
    logic [31:0] chain_beats;
    logic [31:0] turn_end;
    logic [31:0] unturn_end;
    logic [31:0] spacing_end;
    logic [CtxDepth-1:0] ctx_open;
    logic ctx_buf[CtxDepth];
    comp_e ctx_comp[CtxDepth];
    logic chain_waits;
    commit_t commit_fifo[CommitDepth];
    logic [$clog2(CommitDepth)-1:0] commit_head;
    logic [$clog2(CommitDepth)-1:0] commit_tail;
    logic [$clog2(CommitDepth+1)-1:0] commits_open;

    // Jobs in flight by ID, and block-path jobs by context
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding <= '0;
        in_flight   <= '0;
        blocks_open <= '0;
      end else begin
        if (job_take[lane]) outstanding[job[lane].id] <= 1'b1;
        if (result_take[lane]) outstanding[result[lane].id] <= 1'b0;
        in_flight   <= in_flight + CountW'(job_take[lane]) - CountW'(result_take[lane]);
        blocks_open <= blocks_open + CountW'(block_take[lane]) - CountW'(block_done[lane]);
      end
      if (block_take[lane]) begin
        ctx_size[block_ctx[lane]]  <= job[lane].log2_size;
        ctx_chain[block_ctx[lane]] <= job[lane].chain;
      end
      if (first_beat[lane]) first_at[first_ctx[lane]] <= now;
    end

    // Chain jobs of the block path not yet returned, their beats in flight, the
    // cycle after the last read each transposer has marked for them, and the
    // scratch words of every block in flight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        chains_open <= '0;
        chain_beats <= '0;
        ctx_open <= '0;
        turn_end <= '0;
        unturn_end <= '0;
        spacing_end <= '0;
      end else begin
        chains_open <= chains_open + CountW'(block_take[lane] && job[lane].chain)
            - CountW'(result_take[lane] && chain_id[result[lane].id]);
        chain_beats <= chain_beats + (block_take[lane] && job[lane].chain
                                      && job[lane].log2_size != 3'd2
                                      ? beats_of(
            job[lane].log2_size
        ) : 32'd0) - (block_done[lane] && ctx_chain[done_ctx[lane]] &&
                      ctx_size[done_ctx[lane]] != 3'd2 ? beats_of(
            ctx_size[done_ctx[lane]]
        ) : 32'd0);
        if (block_done[lane]) ctx_open[done_ctx[lane]] <= 1'b0;
        if (block_take[lane]) ctx_open[block_ctx[lane]] <= 1'b1;
        if (block_take[lane] && job[lane].chain) begin
          if (now + turn_read(job[lane].log2_size) + beats_of(job[lane].log2_size) > turn_end) begin
            turn_end <= now + turn_read(job[lane].log2_size) + beats_of(job[lane].log2_size);
          end
          if (now + unturn_read(
                  job[lane].log2_size
              ) + beats_of(
                  job[lane].log2_size
              ) > unturn_end) begin
            unturn_end <= now + unturn_read(job[lane].log2_size) + beats_of(job[lane].log2_size);
          end
          spacing_end <= now + beats_of(job[lane].log2_size) + 32'd1;
        end
      end
      if (job_take[lane]) chain_id[job[lane].id] <= block_take[lane] && job[lane].chain;
      if (block_take[lane]) begin
        ctx_buf[block_ctx[lane]]  <= job[lane].scratch;
        ctx_comp[block_ctx[lane]] <= job[lane].comp;
      end
    end

    // A chain job may wait only while its cache half fills, its splice sources
    // are not reconstructed, it could overtake a block of its scratch words,
    // its lane's chain contexts or prediction store are full, or the chain job
    // before it still has reads marked where the new one would read or write
    always_comb begin
      logic [2:0] size;
      size = job[lane].log2_size;
      chain_waits = !filled[job[lane].ctu] || chains_open >= CountW'(ClassCtx)
          || (size == 3'd2 && job[lane].comp == CompY && job[lane].splice != '0)
          || now < spacing_end
          || turn_end + 32'd2 > now + turn_read(size) || unturn_end + 32'd1 > now + unturn_read(
          size) || (size != 3'd2 && (turn_end > now + 32'd4 || unturn_end > now + turn_read(size) +
                                     32'd8 || chain_beats + beats_of(size) > 32'(KeepChainBeats)));
      for (int k = 0; k < CtxDepth; k++) begin
        if (ctx_open[k] && ctx_buf[k] == job[lane].scratch && ctx_comp[k] == job[lane].comp
            && (!ctx_chain[k] || (size == 3'd2 && ctx_size[k] != 3'd2))) begin
          chain_waits = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        loop_first_ptr <= '0;
        loop_done_ptr  <= '0;
      end else begin
        if (loop_first_beat[lane]) loop_first_ptr <= loop_first_ptr + LoopPtrW'(1);
        if (loop_done[lane]) loop_done_ptr <= loop_done_ptr + LoopPtrW'(1);
      end
      if (loop_first_beat[lane]) loop_first_at[loop_first_ptr] <= now;
    end

    // Commits open on this lane, oldest first
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_head  <= '0;
        commit_tail  <= '0;
        commits_open <= '0;
      end else begin
        if (commit_take[lane]) commit_tail <= commit_tail + 1'b1;
        if (commit_done[lane]) commit_head <= commit_head + 1'b1;
        commits_open <= commits_open + commit_take[lane] - commit_done[lane];
      end
      if (commit_take[lane]) commit_fifo[commit_tail] <= commit[lane];
    end

    // verilog_format: off
    // Job, result and commit handshakes
    a_job_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(job_valid[lane]));
    a_job_hold: assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[lane] && !job_ready[lane] |=> job_valid[lane] && $stable(job[lane]));
    a_result_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(result_valid[lane]));
    a_result_hold: assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[lane] && !result_ready[lane] |=> result_valid[lane] && $stable(result[lane]));
    a_commit_known: assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(commit_valid[lane]));
    a_commit_hold: assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid[lane] && !commit_ready[lane]
        |=> commit_valid[lane] && $stable(commit[lane]));

    // Jobs the lanes can run
    a_job_size: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] |-> job[lane].log2_size inside {[3'd2 : 3'd5]});
    a_job_mode: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] |-> job[lane].mode < 6'(NumModes));
    a_job_chroma_size: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] && job[lane].comp != CompY |-> job[lane].log2_size != 3'd5
            || (job[lane].x4 == '0 && job[lane].y4 == '0));
    a_loop_size: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] && job[lane].loop |-> job[lane].log2_size == 3'd2);
    a_block_take: assert property (@(posedge clk) disable iff (!rst_n)
        block_take[lane] |-> job_take[lane] && !job[lane].loop);

    // Every accepted job gives exactly one result with its ID
    a_id_free: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] |-> !outstanding[job[lane].id]);
    a_id_paired: assert property (@(posedge clk) disable iff (!rst_n)
        result_valid[lane] |-> outstanding[result[lane].id]);
    a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
        in_flight <= CountW'(CtxDepth));

    // First prediction beat to the end of the block within the lane latency of
    // the size for a chain job, whatever background blocks are in flight
    a_latency: assert property (@(posedge clk) disable iff (!rst_n)
        block_done[lane] && ctx_chain[done_ctx[lane]]
        |-> now + 32'(ResultLatency) - first_at[done_ctx[lane]]
            <= 32'(lane_latency(ctx_size[done_ctx[lane]])));
    a_chain_taken: assert property (@(posedge clk) disable iff (!rst_n)
        job_valid[lane] && job[lane].chain && !job[lane].loop && !chain_waits |-> job_ready[lane]);
    a_block_class: assert property (@(posedge clk) disable iff (!rst_n)
        block_take[lane] |-> block_ctx[lane][CtxW-1] == job[lane].chain);

    // Chain reads of both transposers fall on the cycles the schedule marked at
    // the accept, and background reads never do
    a_turn_marked: assert property (@(posedge clk) disable iff (!rst_n)
        turn_chain[lane] |-> turn_mark[lane]);
    a_turn_clear: assert property (@(posedge clk) disable iff (!rst_n)
        turn_bg[lane] |-> !turn_mark[lane] && !turn_chain[lane]);
    a_unturn_marked: assert property (@(posedge clk) disable iff (!rst_n)
        unturn_chain[lane] |-> unturn_mark[lane]);
    a_unturn_clear: assert property (@(posedge clk) disable iff (!rst_n)
        unturn_bg[lane] |-> !unturn_mark[lane] && !unturn_chain[lane]);
    a_loop_latency: assert property (@(posedge clk) disable iff (!rst_n)
        loop_done[lane] |-> now - loop_first_at[loop_done_ptr] <= 32'(LaneLatency4x4));
    a_loop_turn: assert property (@(posedge clk) disable iff (!rst_n)
        loop_start[lane] && loop_held_at_take[lane][loop_start_ctx[lane]]
        |-> now <= turn_bound[lane]);

    // One cache read a cycle per lane
    a_read_clash: assert property (@(posedge clk) disable iff (!rst_n)
        !read_clash[lane]);

    // Commits finish in order, each with its last final store write
    a_done_open: assert property (@(posedge clk) disable iff (!rst_n)
        commit_done[lane] |-> commits_open != '0 && fs_en[lane]);
    a_fs_in_commit: assert property (@(posedge clk) disable iff (!rst_n)
        fs_en[lane] |-> commits_open != '0 && fs_half[lane] == commit_fifo[commit_head].fs_half);
    a_commits_bounded: assert property (@(posedge clk) disable iff (!rst_n)
        commits_open <= ($clog2(CommitDepth+1))'(CommitDepth - 1));
    // verilog_format: on
  end

  // Result stalls per lane
  c_lane0_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid[0] && !result_ready[0]);

  c_lane1_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid[1] && !result_ready[1]);

  c_both_lanes_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      g_lane[0].in_flight != '0 && g_lane[1].in_flight != '0);

  // Loop jobs beside a block in flight, and both lanes taking loop jobs
  c_loop_beside_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_take[0] && job[0].loop && g_lane[0].blocks_open != '0);

  c_loop_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_take[0] && job[0].loop && job_take[1] && job[1].loop);

  // A chain result while another block is still in the lane
  c_chain_beside_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      block_done[0] && done_ctx[0][CtxW-1] && g_lane[0].blocks_open > (CountW)'(1));

  // Source slot: reads name only the slot being filled and it goes back once.
  // The k-th CTU start fills cache half k mod 2, and no job is taken for a half
  // whose fill has not finished.

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else if (ctu_take) held <= 1'b1;
    else if (release_valid) held <= 1'b0;
    if (ctu_take) held_slot <= ctu_desc.slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_half <= 1'b1;
      filled <= '0;
    end else begin
      if (release_valid) filled[fill_half] <= 1'b1;
      if (ctu_take) begin
        fill_half <= !fill_half;
        filled[!fill_half] <= 1'b0;
      end
    end
  end

  // verilog_format: off
  a_release_owned: assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> held && release_slot == held_slot);
  a_read_owned: assert property (@(posedge clk) disable iff (!rst_n)
      src_en |-> held && src_slot == held_slot);
  a_read_range: assert property (@(posedge clk) disable iff (!rst_n)
      src_en |-> src_addr < SrcAddrW'(SrcWords));
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_half
    a_half_filled: assert property (@(posedge clk) disable iff (!rst_n)
        job_take[lane] |-> filled[job[lane].ctu] || (release_valid && job[lane].ctu == fill_half));
  end
  // verilog_format: on

endmodule
