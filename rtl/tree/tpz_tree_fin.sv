// Finalize of a kept CU: its edges go into the final map and its modes into
// the mode map, its winner is committed from the scratch slots region by
// region, and its decision list entries are written from the CU's first slot
// while the copies and commits go on. Everything is latched at start, because
// the walk moves on once the commits are queued and the list is still being
// written.
module tpz_tree_fin
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               start,
    // The cost fields of the hypothesis are the walk's, not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input hyp_t               hyp_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [        3:0] cu_x4_in,
    input logic [        3:0] cu_y4_in,
    input logic [        2:0] cu_log2_in,
    input logic               fs_half,
    input logic [DlAddrW-1:0] dl_addr,
    input logic [        2:0] split_count_in,
    input logic [        3:0] split_bits_in,

    output logic               busy,
    output logic               queued,
    output logic [        2:0] copy_pending,
    output logic               done,
    output logic [DlAddrW-1:0] dl_next,

    // A chosen split trial of the evaluation into slot 0
    input logic       split_copy,
    input logic [3:0] split_x4,
    input logic [3:0] split_y4,
    input logic [2:0] split_log2,

    output logic             copy_valid,
    output logic  [MapW-1:0] copy_from,
    output logic  [MapW-1:0] copy_to,
    output comp_e            copy_comp,
    output logic  [     3:0] copy_x4,
    output logic  [     3:0] copy_y4,
    output logic  [     2:0] copy_log2,

    output logic                  fill_valid,
    output logic [3:0]            fill_x4,
    output logic [3:0]            fill_y4,
    output logic [2:0]            fill_log2,
    output logic [3:0][ModeW-1:0] fill_mode,

    output logic    commit_req_valid,
    output logic    commit_req_lane,
    output commit_t commit_req,
    input  logic    commit_req_ready,

    output logic                    dl_wr_en,
    output logic      [DlAddrW-1:0] dl_wr_addr,
    output dl_entry_t               dl_wr_data
);

  typedef enum logic [1:0] {
    StIdle,
    StWork,
    StList
  } state_e;

  state_e state;
  /* verilator lint_off UNUSEDSIGNAL */
  hyp_t hyp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] cu_x4;
  logic [3:0] cu_y4;
  logic [2:0] cu_log2;
  logic [2:0] split_count;
  logic [3:0] split_bits;
  logic list_busy;
  logic [1:0] copy_step;
  logic [2:0] commit_step;
  logic [2:0] commits;
  logic [2:0] luma_commits;
  logic [DlAddrW-1:0] addr;
  logic [4:0] list_step;
  logic list_last;
  logic [2:0] block_log2;
  logic [3:0] block_units;

  always_ff @(posedge clk) begin
    if (state == StIdle && start) begin
      hyp         <= hyp_in;
      cu_x4       <= cu_x4_in;
      cu_y4       <= cu_y4_in;
      cu_log2     <= cu_log2_in;
      split_count <= split_count_in;
      split_bits  <= split_bits_in;
    end
  end

  assign busy = state != StIdle;
  assign queued = state == StList;

  assign block_log2 = cu_log2 == 3'd6 ? 3'd5 : cu_log2;
  assign block_units = 4'd1 << (block_log2 - 3'd2);
  // NxN PUs and the loop split of an 8x8 CU are committed as four 4x4 words
  logic words_4x4;

  assign words_4x4 = hyp.part_nxn || cu_log2 == 3'd3 && hyp.blk_loop[0];
  assign luma_commits = words_4x4 || cu_log2 == 3'd6 ? 3'd4 : 3'd1;
  assign commits = luma_commits + 3'd2;

  // Copies and commits go out side by side
  logic copies_left;
  logic commits_left;
  logic commit_last;

  assign copies_left  = copy_step != 2'd3;
  assign commits_left = commit_step != commits;
  assign commit_last  = !commits_left || commit_step + 3'd1 == commits && commit_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        StIdle: begin
          if (start) begin
            copy_step <= 2'd1;
            commit_step <= '0;
            state <= StWork;
          end
        end
        StWork: begin
          if (copies_left) copy_step <= copy_step + 2'd1;
          if (commits_left && commit_req_ready) commit_step <= commit_step + 3'd1;
          if (copy_step >= 2'd2 && commit_last) state <= StList;
        end
        StList: begin
          if (!list_busy || list_last) begin
            done  <= 1'b1;
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // The list entries are written beside the copies and commits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_busy <= 1'b0;
    end else if (state == StIdle && start) begin
      list_busy <= 1'b1;
    end else if (list_busy && list_last) begin
      list_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == StIdle && start) begin
      addr <= dl_addr;
      list_step <= '0;
    end else if (list_busy) begin
      addr <= addr + 1'b1;
      list_step <= list_step + 5'd1;
    end
  end

  // Map copies. The luma copy goes out in the start cycle, from the inputs,
  // so that a CU started beside this finalize can request luma in the next
  // cycle, and Cb and Cr follow in the two cycles after it. The evaluation's
  // split copy comes only after a result of the next CU, by which time the
  // copies are done.
  always_comb begin
    copy_valid = 1'b1;
    copy_to = FinalMap;
    copy_comp = CompY;
    if (split_copy) begin
      copy_from = MapW'(3);
      copy_to   = MapW'(0);
      copy_x4   = split_x4;
      copy_y4   = split_y4;
      copy_log2 = split_log2;
    end else if (state == StIdle) begin
      copy_valid = start;
      copy_from = MapW'(hyp_in.luma_slot);
      copy_x4 = cu_x4_in;
      copy_y4 = cu_y4_in;
      copy_log2 = cu_log2_in;
    end else begin
      copy_valid = state == StWork && copies_left;
      copy_comp = comp_e'(copy_step);
      copy_from = MapW'(hyp.chroma.slot);
      copy_x4 = {1'b0, cu_x4[3:1]};
      copy_y4 = {1'b0, cu_y4[3:1]};
      copy_log2 = cu_log2 - 3'd1;
    end
  end

  // The mode map is filled in the start cycle, so that a CU started beside
  // this finalize reads its most probable modes from the filled map
  assign fill_valid = state == StIdle && start;
  assign fill_x4    = cu_x4_in;
  assign fill_y4    = cu_y4_in;
  assign fill_log2  = cu_log2_in;
  assign fill_mode  = hyp_in.mode;

  // Chroma components whose copy is still to come, for the next CU's
  // requests. The luma copy is over before the next CU can request.
  assign copy_pending[0] = 1'b0;
  assign copy_pending[1] = state == StWork && copy_step == 2'd1;
  assign copy_pending[2] = state == StWork && copy_step != 2'd3;

  // Commits: luma blocks or PUs from their slots, then Cb and Cr
  always_comb begin
    logic [1:0] slot;
    commit_req = '0;
    commit_req.fs_half = fs_half;
    if (commit_step < luma_commits) begin
      slot = hyp.blk_slot[commit_step[1:0]];
      commit_req.comp = CompY;
      commit_req.from_loop = hyp.blk_loop[commit_step[1:0]];
      commit_req.loop_slot = hyp.blk_loop_slot[commit_step[1:0]];
      if (words_4x4) begin
        commit_req.x4 = cu_x4 + {3'b000, commit_step[0]};
        commit_req.y4 = cu_y4 + {3'b000, commit_step[1]};
        commit_req.log2_size = 3'd2;
      end else begin
        commit_req.x4 = cu_x4 + (commit_step[0] ? block_units : 4'd0);
        commit_req.y4 = cu_y4 + (commit_step[1] ? block_units : 4'd0);
        commit_req.log2_size = block_log2;
      end
    end else begin
      slot = hyp.chroma.slot;
      commit_req.comp = commit_step == luma_commits ? CompCb : CompCr;
      // A loop winner keeps Cb on lane 0 and Cr on lane 1
      if (hyp.chroma.loop) slot[0] = commit_req.comp == CompCr;
      commit_req.from_loop = hyp.chroma.loop;
      commit_req.loop_slot = hyp.chroma.loop_slot;
      commit_req.x4 = {1'b0, cu_x4[3:1]};
      commit_req.y4 = {1'b0, cu_y4[3:1]};
      commit_req.log2_size = cu_log2 - 3'd1;
    end
    commit_req.scratch = slot[1];
    commit_req_lane = slot[0];
  end

  assign commit_req_valid = state == StWork && commits_left;

  // Decision list entries of the CU, in the order of the syntax stream
  assign dl_wr_en = list_busy;
  assign dl_wr_addr = addr;
  assign dl_next = addr;

  tpz_tree_tt u_tt (
      .step       (list_step),
      .cu_x4      (cu_x4),
      .cu_y4      (cu_y4),
      .cu_log2    (cu_log2),
      .part_nxn   (hyp.part_nxn),
      .split      (hyp.split),
      .luma_cbf   (hyp.luma_cbf),
      .chroma_cbf (hyp.chroma.cbf),
      .split_count(split_count),
      .split_bits (split_bits),
      .mode       (hyp.mode),
      .chroma_idx (hyp.chroma.idx),
      .entry      (dl_wr_data),
      .last       (list_last)
  );

endmodule
