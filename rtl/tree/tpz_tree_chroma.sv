// Chroma of a hypothesis. The chroma of an 8x8 CU is one 4x4 block per
// component whatever the luma decides, so every mode that a luma winner can
// make legal runs from the CU's start as a speculative loop job and keeps its
// reconstruction in its loop slot, and each hypothesis then picks its mode from
// the kept J once its luma is decided. Larger CUs run the winner's five
// candidates after the luma decision in groups over the free scratch slots.
module tpz_tree_chroma
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0] lambda,
    input logic [  CostSumW-1:0] dm_cost,
    input logic [  CostSumW-1:0] other_cost,

    // CU
    input logic [3:0] cu_x4,
    input logic [3:0] cu_y4,
    input logic [2:0] cu_log2,
    input logic       fallback,

    // Up-front runs of an 8x8 CU
    input logic                   cu_start,
    input logic                   upper_slots,
    input logic  [1:0]            luma_count,
    input logic  [2:0][ModeW-1:0] luma_cand,
    input logic  [1:0]            pu0_count,
    input logic  [1:0][ModeW-1:0] pu0_cand,
    input logic                   pu0_done,
    input mode_t                  pu0_mode,

    // Choice of one hypothesis, with the luma split of its blocks
    input  logic                        start,
    input  mode_t                       luma_mode,
    input  logic  [          3:0]       split,
    input  logic  [          1:0]       loop_map,
    output logic                        idle,
    output logic                        done,
    output logic  [          1:0]       best_slot,
    output logic  [    DistW-1:0]       best_dist,
    output logic  [ CostSumW-1:0]       best_rate,
    output logic  [          2:0]       best_cand,
    output logic  [          1:0][15:0] best_cbf,
    output logic                        best_loop,
    output logic  [LoopSlotW-1:0]       best_loop_slot,

    // Jobs. Up-front runs go behind the luma candidates.
    output logic  req_valid,
    output logic  req_late,
    output req_t  req,
    input  logic  take,
    input  logic  done_valid,
    // Only the tag, component, flags and costs of a result are ours
    /* verilator lint_off UNUSEDSIGNAL */
    input  done_t done_in,
    /* verilator lint_on UNUSEDSIGNAL */

    // Held edges of a loop winner into its map
    output logic                  edge_valid,
    output logic                  edge_lane,
    output logic  [LoopSlotW-1:0] edge_slot,
    output comp_e                 edge_comp,
    input  logic                  edge_ready,

    // Chroma accumulators of the slots
    input  logic [ScratchSlots-1:0][   DistW-1:0]       acc_dist,
    input  logic [ScratchSlots-1:0][CostSumW-1:0]       acc_rate,
    input  logic [ScratchSlots-1:0][         3:0]       acc_pending,
    input  logic [ScratchSlots-1:0][         1:0][15:0] acc_cbf,
    output logic [ScratchSlots-1:0]                     clear
);

  localparam int unsigned Entries = 10;
  localparam int unsigned EntryW = 4;
  // Up-front jobs in flight at most, so that they never fill the flight table
  // and the pool ahead of the luma and NxN chains
  localparam int unsigned MaxOut = 8;
  localparam int unsigned OutW = 5;

  typedef enum logic [2:0] {
    StIdle,
    StGroup,
    StIssue,
    StWait,
    StCmp,
    StPick,
    StEdges
  } state_e;

  function automatic mode_t chroma_mode(input logic [2:0] index, input mode_t luma);
    mode_t base;
    case (index)
      3'd0: base = ModePlanar;
      3'd1: base = ModeVer;
      3'd2: base = ModeHor;
      3'd3: base = ModeDc;
      default: return luma;
    endcase
    return base == luma ? ModeDiag : base;
  endfunction

  function automatic logic [CostSumW-1:0] idx_cost(
      input logic [2:0] index, input logic [CostSumW-1:0] dm, input logic [CostSumW-1:0] other);
    return index == 3'd4 ? dm : other;
  endfunction

  state_e state;
  logic cu_8x8;
  logic table_pick;
  mode_t win_mode;
  logic [1:0] win_map;

  assign cu_8x8 = cu_log2 == 3'd3;
  assign idle   = state == StIdle;

  // Modes of the up-front runs
  // Planar, vertical, horizontal, DC and 34, then the 2Nx2N candidates and the
  // candidates of NxN PU 0. A mode already listed stays out.
  logic [Entries-1:0][ModeW-1:0] list_mode;
  logic [Entries-1:0] list_valid;
  logic [Entries-1:0][LoopSlotW-1:0] list_slot;
  logic [Entries-1:0] list_defer;

  always_comb begin
    logic [3:0] count;
    list_mode[0] = ModePlanar;
    list_mode[1] = ModeVer;
    list_mode[2] = ModeHor;
    list_mode[3] = ModeDc;
    list_mode[4] = ModeDiag;
    for (int p = 0; p < 5; p++) list_valid[p] = !fallback;
    for (int c = 0; c < 3; c++) begin
      list_mode[5+c]  = luma_cand[c];
      list_valid[5+c] = 2'(c) < luma_count;
    end
    for (int c = 0; c < 2; c++) begin
      list_mode[8+c]  = pu0_cand[c];
      list_valid[8+c] = 2'(c) < pu0_count;
    end
    for (int p = 1; p < Entries; p++) begin
      for (int q = 0; q < p; q++) begin
        if (list_valid[q] && list_mode[q] == list_mode[p]) list_valid[p] = 1'b0;
      end
    end

    // Slots 8 to 15 and slot 1 are free beside the NxN PUs, and 0 to 7 beside
    // the split trial. Only a tenth mode, the second candidate of PU 0, finds
    // no slot. It runs in the first candidate's slot once PU 0 has chosen it.
    count = '0;
    for (int p = 0; p < Entries; p++) begin
      list_slot[p]  = '0;
      list_defer[p] = 1'b0;
      if (list_valid[p]) begin
        if (!upper_slots) list_slot[p] = count;
        else if (count < 4'd8) list_slot[p] = 4'd8 + count;
        else list_slot[p] = 4'd1;
        list_defer[p] = count == 4'd9;
        count = count + 4'd1;
      end
    end
  end

  // Table of the up-front runs
  // A CU's runs start once no run of the previous CU is out, so that every
  // result that comes back belongs to the current table.
  logic measure_wait;
  logic live;
  logic [Entries-1:0][ModeW-1:0] tab_mode;
  logic [Entries-1:0] tab_valid;
  logic [Entries-1:0][LoopSlotW-1:0] tab_slot;
  logic [Entries-1:0] todo;
  logic [Entries-1:0] deferred;
  logic [Entries-1:0][1:0] left;
  logic [Entries-1:0][DistW-1:0] tab_dist;
  logic [Entries-1:0][CostSumW-1:0] tab_rate;
  logic [Entries-1:0][1:0] tab_cbf;
  logic [OutW-1:0] out;
  logic issue_cr;
  logic init;
  logic run_take;
  logic run_back;
  logic [EntryW-1:0] run_entry;

  assign init = measure_wait && out == '0;
  assign run_back = done_valid && done_in.spec && done_in.loop && done_in.comp != CompY;

  always_comb begin
    run_entry = '0;
    for (int p = Entries - 1; p >= 0; p--) begin
      if (todo[p]) run_entry = EntryW'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      measure_wait <= 1'b0;
      live <= 1'b0;
      todo <= '0;
      deferred <= '0;
      out <= '0;
      issue_cr <= 1'b0;
    end else begin
      out <= out + OutW'(run_take) - OutW'(run_back);
      if (cu_start) begin
        measure_wait <= cu_8x8;
        live <= 1'b0;
        todo <= '0;
        deferred <= '0;
        issue_cr <= 1'b0;
      end else if (init) begin
        measure_wait <= 1'b0;
        live <= 1'b1;
        todo <= list_valid & ~list_defer;
        deferred <= list_defer;
      end else begin
        if (run_take) begin
          issue_cr <= !issue_cr;
          if (issue_cr) todo[run_entry] <= 1'b0;
        end
        for (int p = 0; p < Entries; p++) begin
          if (live && pu0_done && deferred[p] && tab_mode[p] == pu0_mode) begin
            deferred[p] <= 1'b0;
            todo[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      tab_mode  <= list_mode;
      tab_valid <= list_valid;
      tab_slot  <= list_slot;
      for (int p = 0; p < Entries; p++) begin
        left[p] <= 2'd2;
        tab_dist[p] <= '0;
        tab_rate[p] <= '0;
        tab_cbf[p] <= '0;
      end
    end else if (run_back) begin
      logic [EntryW-1:0] e;
      e = done_in.cbf_idx;
      left[e] <= left[e] - 2'd1;
      tab_dist[e] <= tab_dist[e] + DistW'(done_in.sse);
      tab_rate[e] <= tab_rate[e] + CostSumW'(done_in.rate);
      tab_cbf[e][done_in.comp==CompCr] <= done_in.cbf;
    end
  end

  // Entries of the winner's five legal modes. They are registered, so the
  // comparison takes its first entry in the cycle after the start.
  logic [4:0][EntryW-1:0] legal_entry;
  logic pick_settled;
  mode_t pick_mode;

  assign pick_mode = state == StIdle ? luma_mode : win_mode;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 5; i++) begin
      mode_t m;
      m = chroma_mode(3'(i), pick_mode);
      legal_entry[i] <= '0;
      for (int p = 0; p < Entries; p++) begin
        if (tab_valid[p] && tab_mode[p] == m) legal_entry[i] <= EntryW'(p);
      end
    end
  end

  // Block layout of a larger CU. The chroma follows the luma transform tree.
  logic [3:0] blocks;
  logic [15:0][3:0] block_x4;
  logic [15:0][3:0] block_y4;
  logic [15:0][2:0] block_log2;
  logic [15:0][3:0] block_idx;

  task automatic build_blocks();
    logic [3:0] count;
    count = '0;
    for (int b = 0; b < 4; b++) begin
      if (b == 0 || cu_log2 == 3'd6) begin
        logic [3:0] bx;
        logic [3:0] by;
        logic [2:0] blog2;
        blog2 = cu_log2 == 3'd6 ? 3'd4 : cu_log2 - 3'd1;
        bx = {1'b0, cu_x4[3:1]} + ((b % 2 == 1) ? 4'd4 : 4'd0);
        by = {1'b0, cu_y4[3:1]} + ((b / 2 == 1) ? 4'd4 : 4'd0);
        if (split[b]) begin
          for (int j = 0; j < 4; j++) begin
            logic [3:0] half;
            half = 4'd1 << (blog2 - 3'd3);
            block_x4[count]   <= bx + ((j % 2 == 1) ? half : 4'd0);
            block_y4[count]   <= by + ((j / 2 == 1) ? half : 4'd0);
            block_log2[count] <= blog2 - 3'd1;
            block_idx[count]  <= 4'(4 * b + j);
            count = count + 4'd1;
          end
        end else begin
          block_x4[count]   <= bx;
          block_y4[count]   <= by;
          block_log2[count] <= blog2;
          block_idx[count]  <= 4'(4 * b);
          count = count + 4'd1;
        end
      end
    end
    blocks <= count;
  endtask

  // Groups of a larger CU over the slots that do not hold the best so far
  logic [2:0] next_cand;
  logic [3:0][2:0] group_cand;
  logic [3:0][1:0] group_slot;
  logic [2:0] group_size;
  logic best_valid;
  logic [1:0] kept_slot;
  logic [2:0] kept_cand;
  logic [3:0] block;
  logic [3:0] issue_index;
  logic [3:0] jobs;
  logic [ScratchSlots-1:0] free;

  assign jobs = {group_size, 1'b0};

  always_comb begin
    for (int s = 0; s < ScratchSlots; s++) free[s] = !(best_valid && kept_slot == 2'(s));
  end

  assign clear = state == StGroup ? free : '0;

  // Requests: a group's Cb and Cr of each member in turn, or an up-front run
  logic group_req;

  assign group_req = state == StIssue && issue_index < jobs;
  assign req_valid = group_req || todo != '0 && out < OutW'(MaxOut);
  assign req_late  = !group_req;
  assign run_take  = take && !group_req;

  always_comb begin
    logic [1:0] member;
    member = issue_index[2:1];
    req = '0;
    req.cu_x4 = cu_x4;
    req.cu_y4 = cu_y4;
    req.cu_log2 = cu_log2;
    if (group_req) begin
      req.comp = issue_index[0] ? CompCr : CompCb;
      req.x4 = block_x4[block];
      req.y4 = block_y4[block];
      req.log2 = block_log2[block];
      req.cbf_idx = block_idx[block];
      req.mode = chroma_mode(group_cand[member], win_mode);
      req.slot = group_slot[member];
      req.src = MapW'(group_slot[member]);
    end else begin
      req.comp = issue_cr ? CompCr : CompCb;
      req.x4 = {1'b0, cu_x4[3:1]};
      req.y4 = {1'b0, cu_y4[3:1]};
      req.log2 = 3'd2;
      req.cbf_idx = run_entry;
      req.mode = tab_mode[run_entry];
      req.slot = {1'b0, issue_cr};
      req.src = FinalMap;
      req.loop = 1'b1;
      req.loop_slot = tab_slot[run_entry];
      req.spec = 1'b1;
    end
  end

  // J comparison: the winner's legal modes from the table in index order, or
  // the best so far and a group
  logic cmp_start;
  logic [2:0] cmp_count;
  logic [2:0] feed;
  logic entry_ready;
  logic [DistW-1:0] entry_dist;
  logic [CostSumW-1:0] entry_rate;
  logic [2:0] best_index;
  logic cmp_done;
  logic last_job;
  logic [2:0] feed_index;
  logic [EntryW-1:0] feed_entry;
  logic [EntryW-1:0] pick_entry;

  assign last_job = take && group_req && issue_index + 4'd1 == jobs;
  assign cmp_start = state == StIdle && start && cu_8x8 || last_job && block + 4'd1 == blocks;
  assign cmp_count = table_pick ? (fallback ? 3'd1 : 3'd5)
      : group_size + (best_valid ? 3'd1 : 3'd0);
  assign feed_index = fallback ? 3'd4 : feed;
  assign feed_entry = legal_entry[feed_index];

  always_comb begin
    logic [1:0] member;
    member = best_valid ? 2'(feed - 3'd1) : feed[1:0];
    entry_ready = 1'b1;
    if (table_pick) begin
      entry_ready = pick_settled && live && left[feed_entry] == '0;
      entry_dist  = tab_dist[feed_entry];
      entry_rate  = tab_rate[feed_entry] + idx_cost(feed_index, dm_cost, other_cost);
    end else if (best_valid && feed == 3'd0) begin
      entry_dist = acc_dist[kept_slot];
      entry_rate = acc_rate[kept_slot] + idx_cost(kept_cand, dm_cost, other_cost);
    end else begin
      entry_ready = acc_pending[group_slot[member]] == '0;
      entry_dist = acc_dist[group_slot[member]];
      entry_rate = acc_rate[group_slot[member]] + idx_cost(group_cand[member], dm_cost, other_cost);
    end
  end

  tpz_tree_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .start      (cmp_start),
      .count      (cmp_count),
      .feed       (feed),
      .entry_ready(entry_ready),
      .entry_dist (entry_dist),
      .entry_rate (entry_rate),
      .best_index (best_index),
      .done       (cmp_done)
  );

  // Winner. The last group's comparison reports it in its done cycle.
  logic group_win;
  logic [1:0] win_member;

  assign win_member = best_valid ? 2'(best_index - 3'd1) : best_index[1:0];
  assign group_win  = state == StCmp && cmp_done && (!best_valid || best_index != 3'd0);
  assign best_slot  = group_win ? group_slot[win_member] : kept_slot;
  assign best_cand  = group_win ? group_cand[win_member] : kept_cand;

  always_comb begin
    if (table_pick) begin
      best_dist = tab_dist[pick_entry];
      best_rate = tab_rate[pick_entry] + idx_cost(best_cand, dm_cost, other_cost);
      best_cbf = '0;
      best_cbf[0][0] = tab_cbf[pick_entry][0];
      best_cbf[1][0] = tab_cbf[pick_entry][1];
    end else begin
      best_dist = acc_dist[best_slot];
      best_rate = acc_rate[best_slot] + idx_cost(best_cand, dm_cost, other_cost);
      best_cbf  = acc_cbf[best_slot];
    end
  end

  assign best_loop = table_pick;
  assign best_loop_slot = tab_slot[pick_entry];

  // Held edges of the winner, Cb from lane 0 and Cr from lane 1
  logic edge_cr;

  assign edge_valid = state == StEdges;
  assign edge_lane  = edge_cr;
  assign edge_slot  = tab_slot[pick_entry];
  assign edge_comp  = edge_cr ? CompCr : CompCb;

  // Done with the second edge write of a pick, or with the last group's
  // comparison
  assign done = state == StEdges && edge_cr && edge_ready
      || state == StCmp && cmp_done && next_cand > 3'd4;

  // The group's chroma accumulators are its own, so no pending job means the
  // group's blocks are all back
  logic group_back;

  assign group_back = acc_pending == '0;

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      issue_index <= '0;
      pick_settled <= 1'b0;
    end else begin
      pick_settled <= (state == StPick || state == StIdle && start && cu_8x8) && live;
      if (take && group_req) issue_index <= issue_index + 4'd1;
      case (state)
        StIdle: begin
          if (start) begin
            win_mode <= luma_mode;
            win_map <= loop_map;
            table_pick <= cu_8x8;
            if (cu_8x8) begin
              state <= StPick;
            end else begin
              build_blocks();
              next_cand <= fallback ? 3'd4 : 3'd0;
              best_valid <= 1'b0;
              state <= StGroup;
            end
          end
        end
        StPick: begin
          if (cmp_done) begin
            pick_entry <= legal_entry[fallback?3'd4 : best_index];
            kept_cand <= fallback ? 3'd4 : best_index;
            kept_slot <= win_map;
            edge_cr <= 1'b0;
            state <= StEdges;
          end
        end
        StEdges: begin
          if (edge_ready) begin
            edge_cr <= 1'b1;
            if (edge_cr) state <= StIdle;
          end
        end
        StGroup: begin
          logic [2:0] size;
          logic [2:0] cand_index;
          size = '0;
          cand_index = next_cand;
          for (int s = 0; s < ScratchSlots; s++) begin
            if (free[s] && cand_index <= 3'd4) begin
              group_cand[size[1:0]] <= cand_index;
              group_slot[size[1:0]] <= 2'(s);
              size = size + 3'd1;
              cand_index = cand_index + 3'd1;
            end
          end
          group_size <= size;
          next_cand <= cand_index;
          block <= '0;
          issue_index <= '0;
          state <= StIssue;
        end
        StIssue: begin
          if (last_job) state <= block + 4'd1 == blocks ? StCmp : StWait;
        end
        StWait: begin
          if (group_back) begin
            block <= block + 4'd1;
            issue_index <= '0;
            state <= StIssue;
          end
        end
        StCmp: begin
          if (cmp_done) begin
            if (group_win) begin
              kept_slot <= group_slot[win_member];
              kept_cand <= group_cand[win_member];
            end
            best_valid <= 1'b1;
            state <= next_cand > 3'd4 ? StIdle : StGroup;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

endmodule
