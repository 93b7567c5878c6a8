// Assertions on tpz_tree: handshakes, job IDs, dependent issue, commits, half ownership, reserves, nominal count
// The checker looks at a few fields of wide buses and ignores the rest
/* verilator lint_off UNUSEDSIGNAL */
module tpz_tree_chk
  import tpz_pkg::*;
#(
    parameter bit NominalCheck = 1'b1,
    parameter bit CuGapCheck   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic      ctu_in_valid,
    input logic      ctu_in_ready,
    input ctu_desc_t ctu_in_desc,
    input logic      ctu_in_cand_half,

    input logic                    cand_en,
    input logic                    cand_release,
    input logic    [   PuIdxW-1:0] cand_pu,
    input narrow_e                 cand_narrow,
    input logic    [NarrowPus-1:0] cand_narrowed_split,

    input logic      rdo_valid,
    input logic      rdo_ready,
    input ctu_desc_t rdo_desc,

    input logic [NumLanes-1:0] job_valid,
    input logic [NumLanes-1:0] job_ready,
    input job_t [NumLanes-1:0] job,

    input logic    [NumLanes-1:0] result_valid,
    input logic    [NumLanes-1:0] result_ready,
    input result_t [NumLanes-1:0] result,

    input logic    [NumLanes-1:0] commit_valid,
    input logic    [NumLanes-1:0] commit_ready,
    input commit_t [NumLanes-1:0] commit,
    input logic    [NumLanes-1:0] commit_done,

    input logic [NumLanes-1:0] fs_wr_en,
    input logic [NumLanes-1:0] fs_wr_half,
    input logic                fs_release,

    input logic      out_valid,
    input logic      out_ready,
    input ctu_done_t out_info,

    // Internal state of the unit
    input logic  [15:0] flight_busy,
    input logic         dl_wr_en,
    input logic         dl_wr_half,
    input logic         cur_half,
    input logic         rdo_sent,
    input logic         ctu_start,
    input logic         pool_overflow,
    input logic         map_edge_valid,
    input comp_e        map_edge_comp,
    input logic         map_copy_valid,
    input comp_e        map_copy_comp,
    input logic         map_ref_valid,
    input comp_e        map_ref_comp,

    // Requests into the flight table and jobs into the lane registers
    input tpz_tree_pkg::req_t       ref_req,
    input logic               [3:0] ref_id,
    input logic                     ref_double,
    input logic                     issue,
    input logic               [3:0] issue_id,

    // CU handed to the evaluation, and whether the CU before it was a fallback
    input logic       cu_start,
    input logic       cu_prev_fallback,
    input logic [3:0] cu_x4,
    input logic [3:0] cu_y4,
    input logic [2:0] cu_log2,
    input logic       cu_fallback,

    // CU the walk enters (at cu_x4, cu_y4, cu_log2), its registered reserves and the CTU's settings.
    // The children's reserves come only for a CU with a hypothesis.
    input logic                              walk_entering,
    input logic                              walk_split_alone,
    input logic                              walk_fallback,
    input tpz_tree_pkg::nom_t                walk_add_chain,
    input tpz_tree_pkg::nom_t                walk_add_beats,
    input tpz_tree_pkg::nom_t                walk_rest_chain,
    input tpz_tree_pkg::nom_t                walk_rest_beats,
    input tpz_tree_pkg::nom_t                walk_res_chain,
    input tpz_tree_pkg::nom_t                walk_res_beats,
    input tpz_tree_pkg::nom_t                walk_kids_chain,
    input logic                              walk_done,
    input logic               [NominalW-1:0] walk_nominal,
    input logic               [         5:0] luma_cols4,
    input logic               [         5:0] luma_rows4,
    input logic               [  DepthW-1:0] depth_min,
    input logic               [  DepthW-1:0] depth_max,
    input logic               [  GuardW-1:0] guard_fallback
);

  // Handshakes
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ctu_in_hold :
  assert property (ctu_in_valid && !ctu_in_ready |=> ctu_in_valid && $stable(
      ctu_in_desc
  ) && $stable(
      ctu_in_cand_half
  ));
  a_rdo_hold :
  assert property (rdo_valid && !rdo_ready |=> rdo_valid && $stable(rdo_desc));
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_info));
  a_known :
  assert property (!$isunknown({ctu_in_valid, rdo_valid, out_valid, cand_en, cand_release}));

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    a_job_hold :
    assert property (job_valid[l] && !job_ready[l] |=> job_valid[l] && $stable(job[l]));
    a_commit_hold :
    assert property (commit_valid[l] && !commit_ready[l] |=> commit_valid[l] && $stable(commit[l]));
    a_lane_known :
    assert property (!$isunknown(
        {job_valid[l], result_valid[l], commit_valid[l], commit_done[l], fs_wr_en[l]}
    ));

    // Jobs go out after the CTU start, to the half being coded, and come back under their own ID
    a_job_after_start :
    assert property (!(job_valid[l] && !rdo_sent));
    a_job_id :
    assert property (!(job_valid[l] && job[l].id[JobIdW-1:4] != '0));
    a_result_in_flight :
    assert property (!(result_valid[l] && (result[l].id[JobIdW-1:4] != '0
        || !flight_busy[result[l].id[3:0]])));
    a_commit_half :
    assert property (!(commit_valid[l] && commit[l].fs_half != cur_half));

    // A result waits only while the other lane's result is taken
    a_result_ready :
    assert property (!(result_valid[l] && !result_ready[l]
        && !(result_valid[1-l] && result_ready[1-l])));
  end

  // Request pool: gathered samples are read once, so the pool must have room.
  // An edge write or a reference request may meet a map copy only in another
  // component, because they share the banks' ports.
  a_pool_room :
  assert property (!pool_overflow);
  a_map_write_alone :
  assert property (!(map_edge_valid && map_copy_valid && map_edge_comp == map_copy_comp));
  a_map_read_alone :
  assert property (!(map_ref_valid && map_copy_valid && map_ref_comp == map_copy_comp));

  // Commits: done pulses match accepted commits, lane by lane
  logic [NumLanes-1:0][4:0] open_commits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_commits <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        open_commits[l] <= open_commits[l] + {4'd0, commit_valid[l] && commit_ready[l]}
            - {4'd0, commit_done[l]};
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_commit
    a_done_open :
    assert property (!(commit_done[l] && open_commits[l] == '0));
  end

  // Candidate half released once per CTU, with at most the next CTU taken ahead
  logic [15:0] taken;
  logic [15:0] released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken    <= '0;
      released <= '0;
    end else begin
      if (ctu_in_valid && ctu_in_ready) taken <= taken + 16'd1;
      if (cand_release) released <= released + 16'd1;
    end
  end

  a_release_once :
  assert property (!(cand_release && released == taken));
  a_release_before_next :
  assert property (!(ctu_in_valid && ctu_in_ready && taken - released > 16'd1));
  a_read_while_held :
  assert property (!(cand_en && released == taken));

  // Rough split choice. We keep the choice that came with the last read of
  // every 2Nx2N PU of depths 0 to 2, which the walk makes before it enters
  // the CU. A CU narrowed to its split is never evaluated, because it takes
  // its split alone, and nothing inside a CU narrowed to its unsplit
  // hypothesis is evaluated.
  localparam logic [2:0][NarrowPuW-1:0] NarrowBase = {5'd5, 5'd1, 5'd0};

  narrow_e narrow_seen[NarrowPus];
  logic cand_read_q;
  logic [PuIdxW-1:0] cand_pu_q;
  logic [1:0] cu_depth;
  logic [7:0] cu_z;
  logic [2:0][NarrowPuW-1:0] cu_pu;
  logic cu_narrow_split;
  logic cu_narrow_unsplit;
  logic cu_within_unsplit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_read_q <= 1'b0;
    end else begin
      cand_read_q <= cand_en;
    end
    cand_pu_q <= cand_pu;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctu_start) begin
      for (int i = 0; i < NarrowPus; i++) narrow_seen[i] <= NarrowNone;
    end else if (cand_read_q && cand_pu_q < PuIdxW'(NarrowPus)) begin
      narrow_seen[NarrowPuW'(cand_pu_q)] <= cand_narrow;
    end
  end

  always_comb begin
    cu_z = {cu_y4[3], cu_x4[3], cu_y4[2], cu_x4[2], cu_y4[1], cu_x4[1], cu_y4[0], cu_x4[0]};
    cu_depth = 2'(3'd6 - cu_log2);
    for (int e = 0; e < 3; e++) cu_pu[e] = NarrowBase[e] + NarrowPuW'(cu_z >> (8 - 2 * e));
    cu_narrow_split   = 1'b0;
    cu_narrow_unsplit = 1'b0;
    cu_within_unsplit = 1'b0;
    for (int e = 0; e < 3; e++) begin
      if (2'(e) == cu_depth && narrow_seen[cu_pu[e]] == NarrowSplit) cu_narrow_split = 1'b1;
      if (2'(e) == cu_depth && narrow_seen[cu_pu[e]] == NarrowUnsplit) cu_narrow_unsplit = 1'b1;
      if (2'(e) < cu_depth && narrow_seen[cu_pu[e]] == NarrowUnsplit) cu_within_unsplit = 1'b1;
    end
  end

  a_narrow_depth :
  assert property (!(cand_read_q && cand_pu_q >= PuIdxW'(NarrowPus) && cand_narrow != NarrowNone));
  a_narrow_split_not_evaluated :
  assert property (!(cu_start && cu_narrow_split));
  a_narrow_unsplit_no_split :
  assert property (!(cu_start && cu_within_unsplit));

  // The store's vector of CUs narrowed to their split agrees with its read
  // port, and holds only CUs that the walk may narrow, so the reserves need
  // no shape of their own for the choice
  a_narrowed_split_read :
  assert property (!(cand_read_q && cand_pu_q < PuIdxW'(NarrowPus)
      && (cand_narrow == NarrowSplit) != cand_narrowed_split[NarrowPuW'(cand_pu_q)]));
  a_narrowed_split_shape :
  assert property (!(walk_entering && cu_depth != 2'd3
      && walk_split_alone != cand_narrowed_split[cu_pu[cu_depth]]));

  // A CU narrowed to its split takes its split alone on entry, whatever the
  // guard, with nothing counted and no fallback
  a_split_alone_at_once :
  assert property (!(walk_entering && walk_split_alone
      && (walk_fallback || walk_add_chain != '0 || walk_add_beats != '0)));

  c_narrow_split_alone :
  cover property (walk_entering && walk_split_alone);
  c_narrow_unsplit :
  cover property (cu_start && cu_narrow_unsplit && !cu_fallback);

  // Reserves of the fallback walk, worked out again by depth and z-scan index
  // from the CU shapes and the choice bits, against the walk's on every entry
  localparam int FallbackChain[4] = '{852, 216, 70, 34};
  localparam int FallbackBeats[4] = '{384, 96, 24, 6};
  localparam int NxnFallbackChain = 48;
  localparam int NxnFallbackBeats = 6;

  int reserve_chain[4][64];
  int reserve_beats[4][64];

  always_comb begin
    for (int d = 3; d >= 0; d--) begin
      for (int k = 0; k < 64; k++) begin
        int   size4;
        int   x4;
        int   y4;
        logic coded;
        logic whole;
        logic split;
        reserve_chain[d][k] = 0;
        reserve_beats[d][k] = 0;
        if (k < (1 << (2 * d))) begin
          size4 = 16 >> d;
          x4 = 0;
          y4 = 0;
          for (int b = 0; b < d; b++) begin
            x4 += ((k >> (2 * b)) & 1) << b;
            y4 += ((k >> (2 * b + 1)) & 1) << b;
          end
          x4 *= size4;
          y4 *= size4;
          coded = x4 < int'(luma_cols4) && y4 < int'(luma_rows4);
          whole = x4 + size4 <= int'(luma_cols4) && y4 + size4 <= int'(luma_rows4);
          split = d < 3 && cand_narrowed_split[int'(NarrowBase[d])+k];
          if (coded && whole && d >= int'(depth_min) && !split) begin
            reserve_chain[d][k] = FallbackChain[d];
            reserve_beats[d][k] = FallbackBeats[d];
          end else if (coded && whole && d == 3 && depth_max == 3'd4) begin
            reserve_chain[d][k] = NxnFallbackChain;
            reserve_beats[d][k] = NxnFallbackBeats;
          end else if (coded && d < 3) begin
            for (int j = 0; j < 4; j++) begin
              reserve_chain[d][k] += reserve_chain[d+1][4*k+j];
              reserve_beats[d][k] += reserve_beats[d+1][4*k+j];
            end
          end
        end
      end
    end
  end

  int   entered;
  int   kids_chain;
  logic cu_has_2n;

  always_comb begin
    entered = int'(cu_z) >> (8 - 2 * int'(cu_depth));
    cu_has_2n = int'(cu_x4) + (16 >> cu_depth) <= int'(luma_cols4)
        && int'(cu_y4) + (16 >> cu_depth) <= int'(luma_rows4) && 3'(cu_depth) >= depth_min;
    kids_chain = 0;
    if (cu_depth != 2'd3) begin
      for (int j = 0; j < 4; j++) kids_chain += reserve_chain[cu_depth+1][4*entered+j];
    end
  end

  a_reserve :
  assert property (!(walk_entering && (int'(walk_res_chain) != reserve_chain[cu_depth][entered]
      || int'(walk_res_beats) != reserve_beats[cu_depth][entered])));
  a_kids_reserve :
  assert property (!(walk_entering && cu_depth != 2'd3 && cu_has_2n
      && int'(walk_kids_chain) != kids_chain));

  // Rest of every CU below the 64x64 CU: its parent's rest, the reserves of
  // the siblings after it, and H in the chain when the parent codes an
  // unsplit hypothesis, so never after a split alone
  localparam int DecisionCost = 4;

  int parent_rest_chain[3];
  int parent_rest_beats[3];
  logic parent_codes[3];
  int later_chain;
  int later_beats;
  int rest_chain;
  int rest_beats;

  always_ff @(posedge clk) begin
    if (walk_entering && cu_depth != 2'd3) begin
      parent_rest_chain[cu_depth] <= int'(walk_rest_chain);
      parent_rest_beats[cu_depth] <= int'(walk_rest_beats);
      parent_codes[cu_depth] <= cu_has_2n && !walk_split_alone;
    end
  end

  always_comb begin
    later_chain = 0;
    later_beats = 0;
    for (int j = 1; j < 4; j++) begin
      if ((entered & 3) < j) begin
        later_chain += reserve_chain[cu_depth][(entered&~3)+j];
        later_beats += reserve_beats[cu_depth][(entered&~3)+j];
      end
    end
    rest_chain = 0;
    rest_beats = 0;
    if (cu_depth != 2'd0) begin
      rest_chain = parent_rest_chain[cu_depth-1] + later_chain
          + (parent_codes[cu_depth-1] ? DecisionCost : 0);
      rest_beats = parent_rest_beats[cu_depth-1] + later_beats;
    end
  end

  a_rest :
  assert property (!(walk_entering && (int'(walk_rest_chain) != rest_chain
      || int'(walk_rest_beats) != rest_beats)));

  // The count stays within GUARD_FALLBACK, because PUSH ensures that the CTU's reserve fits
  a_count_within_limit :
  assert property (!(walk_done && 32'(walk_nominal) > 32'(guard_fallback)));

  // Final store halves held by tpz_out
  logic [1:0] out_owns;
  logic oldest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_owns <= '0;
      oldest   <= 1'b0;
    end else begin
      if (fs_release) begin
        out_owns[oldest] <= 1'b0;
        oldest <= !oldest;
      end
      if (out_valid && out_ready) out_owns[out_info.fs_half] <= 1'b1;
    end
  end

  a_handover_free :
  assert property (!(out_valid && out_ready && out_owns[out_info.fs_half]));
  a_release_owned :
  assert property (!(fs_release && !out_owns[oldest]));
  a_dl_not_owned :
  assert property (!(dl_wr_en && out_owns[dl_wr_half]));
  a_dl_count :
  assert property (!(out_valid && out_info.dl_count == '0));

  for (genvar l = 0; l < NumLanes; l++) begin : g_owner
    a_fs_wr_not_owned :
    assert property (!(fs_wr_en[l] && out_owns[fs_wr_half[l]]));
  end

  // Real cycles from the first job of a CTU to its last result, against the
  // nominal count that comes with the CTU. The next CTU is taken while this
  // one runs, so the count restarts at the CTU start.
  logic counting;
  logic [31:0] elapsed;
  logic [31:0] real_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting    <= 1'b0;
      elapsed     <= '0;
      real_cycles <= '0;
    end else begin
      if (ctu_start) begin
        counting    <= 1'b0;
        real_cycles <= '0;
      end else if (!counting && (job_valid & job_ready) != '0) begin
        counting    <= 1'b1;
        elapsed     <= 32'd1;
        real_cycles <= 32'd1;
      end else if (counting) begin
        elapsed <= elapsed + 32'd1;
        if ((result_valid & result_ready) != '0) real_cycles <= elapsed + 32'd1;
      end
    end
  end

  // Real cycles against the count per CTU, for the log
  logic out_seen;
  int ctus_seen;
  int ctus_over;
  int excess_max;
  longint real_sum;
  int real_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_seen   <= 1'b0;
      ctus_seen  <= 0;
      ctus_over  <= 0;
      excess_max <= 0;
      real_sum   <= 0;
      real_max   <= 0;
    end else begin
      out_seen <= out_valid;
      if (out_valid && !out_seen) begin
        ctus_seen <= ctus_seen + 1;
        real_sum  <= real_sum + longint'(real_cycles);
        if (int'(real_cycles) > real_max) real_max <= int'(real_cycles);
        if (real_cycles > 32'(out_info.nominal)) begin
          ctus_over <= ctus_over + 1;
          if (int'(real_cycles - 32'(out_info.nominal)) > excess_max) begin
            excess_max <= int'(real_cycles - 32'(out_info.nominal));
          end
        end
      end
    end
  end

  if (NominalCheck) begin : g_nominal
    a_nominal :
    assert property (!(out_valid && !$past(
        out_valid
    ) && out_info.nominal != '1 && real_cycles > 32'(out_info.nominal)));
  end

  // Dependent issue. A table of pending edge writes names, for every accepted
  // request, the jobs in flight that write its reference units. Those jobs
  // must be back before the request goes to its lane, and the request must go
  // in the cycle after the last of them unless its lane port is held or
  // another job goes in that cycle.
  localparam int unsigned Ids = 16;
  localparam int unsigned SlotMaps = 4;

  typedef struct packed {
    logic valid;
    logic [3:0] id;
    logic [31:0] generation;
  } writer_t;

  // By map, component, field (bottom row, right column), unit row and column
  writer_t writer[SlotMaps][3][2][16][16];
  logic [Ids-1:0] outstanding;
  logic [Ids-1:0] queued;
  logic [Ids-1:0][31:0] generation;
  logic [Ids-1:0][Ids-1:0] depends;
  logic [Ids-1:0] waited;
  logic [Ids-1:0] lane_of;
  logic [Ids-1:0][31:0] accepted_at;
  logic [Ids-1:0][31:0] last_return;
  logic [31:0] now;
  logic [NumLanes-1:0] port_free;

  assign port_free = ~job_valid | job_ready;

  function automatic int source_map(input tpz_tree_pkg::req_t r, input int x, input int y);
    int cu_x;
    int cu_y;
    int cu_units;
    int trial_units;
    cu_x = int'(r.cu_x4);
    cu_y = int'(r.cu_y4);
    cu_units = 1 << (int'(r.cu_log2) - 2);
    trial_units = 1 << (int'(r.trial_log2) - 2);
    if (r.comp != CompY) begin
      cu_x = cu_x / 2;
      cu_y = cu_y / 2;
      cu_units = cu_units / 2;
    end
    if (r.trial && r.comp == CompY && x >= int'(r.trial_x4) && x < int'(r.trial_x4) + trial_units
        && y >= int'(r.trial_y4) && y < int'(r.trial_y4) + trial_units) begin
      return int'(r.trial_src);
    end
    if (x >= cu_x && x < cu_x + cu_units && y >= cu_y && y < cu_y + cu_units) return int'(r.src);
    return SlotMaps;
  endfunction

  function automatic logic pending(input writer_t w, input logic [Ids-1:0] open,
                                   input logic [Ids-1:0][31:0] current);
    return w.valid && open[w.id] && current[w.id] == w.generation;
  endfunction

  logic [Ids-1:0] ref_depends;

  always_comb begin
    int c;
    int side;
    int plane;
    int x4;
    int y4;
    logic [LoopUnits-1:0] spliced;
    writer_t w;
    w = '0;
    c = int'(ref_req.comp);
    side = 2 << (int'(ref_req.log2) - 2);
    plane = c == 0 ? 16 : 8;
    x4 = int'(ref_req.x4);
    y4 = int'(ref_req.y4);
    for (int u = 0; u < LoopUnits; u++) begin
      spliced[u] = ref_req.loop && ref_req.comp == CompY && ref_req.splice[u].take;
    end
    ref_depends = '0;
    for (int j = 0; j < side; j++) begin
      int   m;
      logic skip;
      skip = j == 0 && spliced[1] || j == 1 && spliced[0];
      m = source_map(ref_req, x4 - 1, y4 + j);
      if (x4 > 0 && y4 + j < plane && m < SlotMaps && !skip) begin
        w = writer[m][c][1][y4+j][x4-1];
        if (pending(w, outstanding, generation)) ref_depends[w.id] = 1'b1;
      end
      skip = j == 0 && spliced[3] || j == 1 && spliced[4];
      m = source_map(ref_req, x4 + j, y4 - 1);
      if (y4 > 0 && x4 + j < plane && m < SlotMaps && !skip) begin
        w = writer[m][c][0][y4-1][x4+j];
        if (pending(w, outstanding, generation)) ref_depends[w.id] = 1'b1;
      end
    end
    if (x4 > 0 && y4 > 0 && !spliced[2] && source_map(ref_req, x4 - 1, y4 - 1) < SlotMaps) begin
      for (int field = 0; field < 2; field++) begin
        w = writer[source_map(ref_req, x4-1, y4-1)][c][field][y4-1][x4-1];
        if (pending(w, outstanding, generation)) ref_depends[w.id] = 1'b1;
      end
    end
  end

  // A dependency is dropped when its result returns, because the ID is
  // given out again right after
  logic [Ids-1:0] returning;

  always_comb begin
    returning = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (result_valid[l] && result_ready[l]) returning[result[l].id[3:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      queued      <= '0;
      generation  <= '0;
      depends     <= '0;
      waited      <= '0;
      now         <= '0;
    end else begin
      now <= now + 32'd1;
      outstanding <= outstanding & ~returning;
      for (int f = 0; f < Ids; f++) begin
        depends[f] <= depends[f] & ~returning;
        if ((depends[f] & returning) != '0) last_return[f] <= now;
      end
      if (issue) queued[issue_id] <= 1'b0;
      if (map_ref_valid) begin
        outstanding[ref_id] <= 1'b1;
        queued[ref_id]      <= 1'b1;
        generation[ref_id]  <= generation[ref_id] + 32'd1;
        depends[ref_id]     <= ref_depends & ~returning;
        waited[ref_id]      <= ref_depends != '0;
        lane_of[ref_id]     <= ref_req.slot[0];
        accepted_at[ref_id] <= now;
        if ((ref_depends & returning) != '0) last_return[ref_id] <= now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < SlotMaps; m++) begin
        for (int c = 0; c < 3; c++) begin
          for (int field = 0; field < 2; field++) begin
            for (int y = 0; y < 16; y++) begin
              for (int x = 0; x < 16; x++) writer[m][c][field][y][x].valid <= 1'b0;
            end
          end
        end
      end
    end else if (map_ref_valid && !ref_req.spec) begin
      int c;
      int span;
      int x4;
      int y4;
      writer_t w;
      c = int'(ref_req.comp);
      span = 1 << (int'(ref_req.log2) - 2);
      x4 = int'(ref_req.x4);
      y4 = int'(ref_req.y4);
      w = '{valid: 1'b1, id: ref_id, generation: generation[ref_id] + 32'd1};
      for (int k = 0; k < span; k++) begin
        writer[ref_req.slot][c][0][y4+span-1][x4+k] <= w;
        writer[ref_req.slot][c][1][y4+k][x4+span-1] <= w;
      end
    end
  end

  // First cycle in which a dependent job may go
  logic [Ids-1:0] just_ready;

  always_comb begin
    for (int f = 0; f < Ids; f++) begin
      just_ready[f] = queued[f] && waited[f] && depends[f] == '0 && last_return[f] == now - 32'd1;
    end
  end

  a_issue_after_writers :
  assert property (!(issue && depends[issue_id] != '0));
  a_one_writer :
  assert property (!(map_ref_valid && ref_double));

  for (genvar f = 0; f < Ids; f++) begin : g_issue
    a_issue_delay :
    assert property (!(just_ready[f] && !issue && port_free[lane_of[f]]));
  end

  // Issue figures, printed at the end of the run
  int dependent_jobs;
  int delay_max;
  int free_jobs;
  int free_fast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dependent_jobs <= 0;
      delay_max      <= 0;
      free_jobs      <= 0;
      free_fast      <= 0;
    end else if (issue) begin
      if (waited[issue_id]) begin
        dependent_jobs <= dependent_jobs + 1;
        if (int'(now + 32'd1 - last_return[issue_id]) > delay_max) begin
          delay_max <= int'(now + 32'd1 - last_return[issue_id]);
        end
      end else begin
        free_jobs <= free_jobs + 1;
        if (now + 32'd1 - accepted_at[issue_id] == 32'd2) free_fast <= free_fast + 1;
      end
    end
  end

  final begin
    $display(
        "tpz_tree_chk: %0d jobs on a free path, %0d of them on the lane port 2 cycles after the request",
        free_jobs, free_fast);
    $display("tpz_tree_chk: %0d jobs waited for a result, issue delay at most %0d cycles",
             dependent_jobs, delay_max);
    $display(
        "tpz_tree_chk: %0d CTUs, real cycles mean %0d max %0d, %0d CTUs above the count by at most %0d",
        ctus_seen, ctus_seen > 0 ? int'(real_sum / longint'(ctus_seen)) : 0, real_max, ctus_over,
        excess_max);
  end

  // Gap between CUs: from the last result taken before a CU starts in the
  // evaluation, which its predecessor's decision needed, to the first job of
  // the CU offered to a lane. A fallback CU decides nothing, so the next CU's
  // first job is bounded like any dependent job. Other CUs add their decision.
  localparam int unsigned CuGapLimit = 2;

  logic [31:0] result_at;
  logic [31:0] gap_from;
  logic [31:0] cu_started_at;
  logic cu_waiting;
  logic cu_seen;
  logic gap_bounded;
  logic [NumLanes-1:0] held_q;
  logic [NumLanes-1:0] offered;
  logic [31:0] cu_gap;

  assign offered = job_valid & ~held_q;
  assign cu_gap  = now - gap_from;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= job_valid & ~job_ready;
    end
  end

  int cu_count;
  int cu_gap_max;
  longint cu_gap_sum;
  int fallback_count;
  int fallback_gap_max;
  longint fallback_gap_sum;
  longint cu_cycle_sum;
  int cu_cycle_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_at        <= '0;
      cu_waiting       <= 1'b0;
      cu_seen          <= 1'b0;
      gap_bounded      <= 1'b0;
      cu_count         <= 0;
      cu_gap_max       <= 0;
      cu_gap_sum       <= 0;
      fallback_count   <= 0;
      fallback_gap_max <= 0;
      fallback_gap_sum <= 0;
      cu_cycle_sum     <= 0;
      cu_cycle_count   <= 0;
    end else begin
      if ((result_valid & result_ready) != '0) result_at <= now;
      if (ctu_start) begin
        cu_seen    <= 1'b0;
        cu_waiting <= 1'b0;
      end else if (cu_start) begin
        cu_seen       <= 1'b1;
        cu_waiting    <= cu_seen;
        gap_from      <= result_at;
        gap_bounded   <= cu_prev_fallback;
        cu_started_at <= now;
        if (cu_seen) begin
          cu_cycle_sum   <= cu_cycle_sum + longint'(32'(now - cu_started_at));
          cu_cycle_count <= cu_cycle_count + 1;
        end
      end else if (cu_waiting && offered != '0) begin
        cu_waiting <= 1'b0;
        cu_count   <= cu_count + 1;
        cu_gap_sum <= cu_gap_sum + longint'(cu_gap);
        if (int'(cu_gap) > cu_gap_max) cu_gap_max <= int'(cu_gap);
        if (gap_bounded) begin
          fallback_count   <= fallback_count + 1;
          fallback_gap_sum <= fallback_gap_sum + longint'(cu_gap);
          if (int'(cu_gap) > fallback_gap_max) fallback_gap_max <= int'(cu_gap);
        end
      end
    end
  end

  if (CuGapCheck) begin : g_cu_gap
    a_cu_gap :
    assert property (!(cu_waiting && !cu_start && offered != '0 && gap_bounded
        && cu_gap > 32'(CuGapLimit)));
  end

  final begin
    $display(
        "tpz_tree_chk: %0d CUs, gap from the last result to the next CU's first job mean %0d max %0d cycles",
        cu_count, cu_count > 0 ? int'(cu_gap_sum / longint'(cu_count)) : 0, cu_gap_max);
    $display(
        "tpz_tree_chk: %0d CUs after a fallback CU, gap mean %0d max %0d cycles, %0d cycles per CU start mean",
        fallback_count, fallback_count > 0 ? int'(fallback_gap_sum / longint'(fallback_count)) : 0,
        fallback_gap_max, cu_cycle_count > 0 ? int'(cu_cycle_sum / longint'(cu_cycle_count)) : 0);
  end

  // Cover points
  c_handover_while_read :
  cover property (out_valid && out_ready && out_owns[!out_info.fs_half]);
  c_both_lanes_commit :
  cover property (commit_valid == 2'b11);
  c_both_results :
  cover property (result_valid == 2'b11);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
