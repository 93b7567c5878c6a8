// Job issue to the two RDO lanes, result return and scratch-to-store commits.
// A request reads its references from the edge maps and goes to its lane's
// register in the next cycle. When a job still in flight writes one of its
// reference units, the request waits in the hold pool (tpz_tree_pool) instead,
// and the unit is patched from that job's result in the cycle after the result
// is taken, so the dependent job reaches the lane port two cycles after the
// result.
module tpz_tree_lanes
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned Flights = 1 << FlightW
) (
    input logic clk,
    input logic rst_n,

    // CTU context
    input tag_t tag,
    input qp_t  qp,
    input logic ctu_half,
    input logic bit_depth_10,

    // Job requests from the evaluation
    input  logic req_valid,
    input  req_t req,
    output logic req_ready,

    // Reference read from the edge maps, data one cycle later
    output logic                            ref_valid,
    output req_t                            ref_req,
    input  logic [MaxRefs-1:0][SampleW-1:0] ref_samples,
    input  logic [MaxRefs-1:0]              ref_avail,

    tpz_job_if.source    job0,
    tpz_job_if.source    job1,
    tpz_result_if.sink   result0,
    tpz_result_if.sink   result1,
    tpz_commit_if.source commit0,
    tpz_commit_if.source commit1,

    // Finished jobs
    output logic  done_valid,
    output done_t done,

    // Held edges of a loop slot's newest result into a slot map
    input  logic                  loop_edge_valid,
    input  logic                  loop_edge_lane,
    input  logic  [LoopSlotW-1:0] loop_edge_slot,
    input  logic  [     MapW-1:0] loop_edge_map,
    input  comp_e                 loop_edge_comp,
    input  logic  [          3:0] loop_edge_x4,
    input  logic  [          3:0] loop_edge_y4,
    output logic                  loop_edge_ready,

    // Edges of a finished job into its slot map, in the cycle its result is taken
    output logic                          edge_valid,
    output logic  [MapW-1:0]              edge_map,
    output comp_e                         edge_comp,
    output logic  [     3:0]              edge_x4,
    output logic  [     3:0]              edge_y4,
    output logic  [     2:0]              edge_log2,
    output logic  [    31:0][SampleW-1:0] edge_bottom,
    output logic  [    31:0][SampleW-1:0] edge_right,

    // Commit requests and status
    input  logic    commit_req_valid,
    input  logic    commit_req_lane,
    input  commit_t commit_req,
    output logic    commit_req_ready,
    output logic    idle,
    output logic    commits_idle
);

  // Bookkeeping of a job in flight
  typedef struct packed {
    logic [CbfIdxW-1:0] cbf_idx;
    comp_e comp;
    logic [1:0] slot;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2;
    logic loop;
    logic [LoopSlotW-1:0] loop_slot;
    logic spec;
  } flight_t;

  flight_t flight[Flights];
  logic [Flights-1:0] flight_busy;
  logic [FlightW-1:0] free_id;
  logic free_found;

  always_comb begin
    free_id = '0;
    free_found = 1'b0;
    for (int f = Flights - 1; f >= 0; f--) begin
      if (!flight_busy[f]) begin
        free_id = FlightW'(f);
        free_found = 1'b1;
      end
    end
  end

  // Commits, and the check that a job does not overwrite what a commit still reads
  logic req_blocked;

  tpz_tree_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_comp        (req.comp),
      .job_x4          (req.x4),
      .job_y4          (req.y4),
      .job_log2        (req.log2),
      .job_slot        (req.slot),
      .job_loop        (req.loop),
      .job_loop_slot   (req.loop_slot),
      .job_blocked     (req_blocked),
      .commit0         (commit0),
      .commit1         (commit1),
      .commit_req_valid(commit_req_valid),
      .commit_req_lane (commit_req_lane),
      .commit_req      (commit_req),
      .commit_req_ready(commit_req_ready),
      .commits_idle    (commits_idle)
  );

  // Reference units of a request: left column top to bottom in 0 to 15, above
  // row left to right in 16 to 31, then the corner
  localparam int unsigned SideUnits = (RefUnits - 1) / 2;
  localparam int unsigned CornerUnit = 2 * SideUnits;

  function automatic logic in_block(input logic [4:0] ux, input logic [4:0] uy,
                                    input logic [3:0] x4, input logic [3:0] y4,
                                    input logic [2:0] log2);
    logic [4:0] span;
    span = 5'd1 << (log2 - 3'd2);
    return ux >= {1'b0, x4} && ux < {1'b0, x4} + span && uy >= {1'b0, y4} && uy < {1'b0, y4} + span;
  endfunction

  // Map a unit is read from, as the edge maps choose it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MapW-1:0] unit_map(input req_t r, input logic [4:0] ux,
                                               input logic [4:0] uy);
    logic [3:0] cu_x4;
    logic [3:0] cu_y4;
    logic [2:0] cu_log2;
    cu_x4   = r.comp == CompY ? r.cu_x4 : {1'b0, r.cu_x4[3:1]};
    cu_y4   = r.comp == CompY ? r.cu_y4 : {1'b0, r.cu_y4[3:1]};
    cu_log2 = r.comp == CompY ? r.cu_log2 : r.cu_log2 - 3'd1;
    if (r.trial && r.comp == CompY && in_block(ux, uy, r.trial_x4, r.trial_y4, r.trial_log2)) begin
      return r.trial_src;
    end
    if (in_block(ux, uy, cu_x4, cu_y4, cu_log2)) return r.src;
    return FinalMap;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Stale units. Edges reach the maps in the cycle after their result is
  // taken, so every non-speculative job still in flight in the request cycle,
  // the one returning in it included, writes units the read misses. We place
  // each job relative to the request first, so a unit compares its own
  // constant offset with the job's first and last row and column.
  logic [Flights-1:0] live;
  logic signed [Flights-1:0][5:0] first_col;
  logic signed [Flights-1:0][5:0] last_col;
  logic signed [Flights-1:0][5:0] first_row;
  logic signed [Flights-1:0][5:0] last_row;
  logic [RefUnits-1:0] req_stale;
  logic [RefUnits-1:0][FlightW-1:0] req_src;
  logic req_corner_bottom;
  logic req_double;

  always_comb begin
    for (int f = 0; f < Flights; f++) begin
      logic signed [5:0] span;
      span = 6'sd1 <<< (flight[f].log2 - 3'd2);
      live[f] = flight_busy[f] && !flight[f].spec && flight[f].comp == req.comp;
      first_col[f] = $signed({2'b00, flight[f].x4}) - $signed({2'b00, req.x4});
      first_row[f] = $signed({2'b00, flight[f].y4}) - $signed({2'b00, req.y4});
      last_col[f] = first_col[f] + span - 6'sd1;
      last_row[f] = first_row[f] + span - 6'sd1;
    end
  end

  always_comb begin
    logic [4:0] plane;
    logic [4:0] side;
    logic [RefUnits-1:0] used;
    logic [RefUnits-1:0][MapW-1:0] map;

    plane = req.comp == CompY ? 5'd16 : 5'd8;
    side  = 5'd2 << (req.log2 - 3'd2);
    for (int j = 0; j < SideUnits; j++) begin
      used[j] = req.x4 != '0 && 5'(j) < side && {1'b0, req.y4} + 5'(j) < plane;
      map[j] = unit_map(req, {1'b0, req.x4} - 5'd1, {1'b0, req.y4} + 5'(j));
      used[SideUnits+j] = req.y4 != '0 && 5'(j) < side && {1'b0, req.x4} + 5'(j) < plane;
      map[SideUnits+j] = unit_map(req, {1'b0, req.x4} + 5'(j), {1'b0, req.y4} - 5'd1);
    end
    used[CornerUnit] = req.x4 != '0 && req.y4 != '0;
    map[CornerUnit]  = unit_map(req, {1'b0, req.x4} - 5'd1, {1'b0, req.y4} - 5'd1);

    // Spliced units come from the loop stores
    if (req.loop && req.comp == CompY) begin
      if (req.splice[0].take) used[1] = 1'b0;
      if (req.splice[1].take) used[0] = 1'b0;
      if (req.splice[2].take) used[CornerUnit] = 1'b0;
      if (req.splice[3].take) used[SideUnits] = 1'b0;
      if (req.splice[4].take) used[SideUnits+1] = 1'b0;
    end

    req_stale = '0;
    req_src = '0;
    req_corner_bottom = 1'b0;
    req_double = 1'b0;
    for (int u = 0; u < RefUnits; u++) begin
      for (int f = Flights - 1; f >= 0; f--) begin
        logic signed [5:0] col;
        logic signed [5:0] row;
        logic on_bottom;
        logic on_right;
        logic hit;
        col = u < SideUnits || u == CornerUnit ? -6'sd1 : 6'(u - SideUnits);
        row = u < SideUnits ? 6'(u) : -6'sd1;
        on_bottom = last_row[f] == row && first_col[f] <= col && col <= last_col[f];
        on_right = last_col[f] == col && first_row[f] <= row && row <= last_row[f];
        hit = used[u] && live[f] && map[u] == MapW'(flight[f].slot);
        if (u < SideUnits) hit = hit && on_right;
        else if (u < CornerUnit) hit = hit && on_bottom;
        else hit = hit && (on_bottom || on_right);
        if (hit) begin
          req_double   = req_double || req_stale[u];
          req_stale[u] = 1'b1;
          req_src[u]   = FlightW'(f);
          if (u == CornerUnit) req_corner_bottom = on_bottom;
        end
      end
    end
  end

  // Lane register state
  logic [NumLanes-1:0] job_valid;
  logic [NumLanes-1:0] job_ready;
  job_t job_q[NumLanes];
  logic [NumLanes-1:0] port_loop;
  logic [NumLanes-1:0][LoopSlotW-1:0] port_loop_slot;

  assign job_ready = {job1.ready, job0.ready};

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      port_loop[l] = job_q[l].loop;
      port_loop_slot[l] = job_q[l].loop_slot;
    end
  end

  // Gather stage and hold pool
  logic pool_room;
  logic pool_empty;
  logic take;
  result_t taken;
  logic taken_edges;
  logic [FlightW-1:0] taken_id;
  logic issue;
  // Only the lane, buffer, block, loop and splice fields are used past the request
  /* verilator lint_off UNUSEDSIGNAL */
  req_t issue_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FlightW-1:0] issue_id;
  logic [MaxRefs-1:0][SampleW-1:0] issue_refs;
  logic [MaxRefs-1:0] issue_avail;

  tpz_tree_pool u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_taken        (ref_valid),
      .req              (req),
      .req_id           (free_id),
      .req_stale        (req_stale),
      .req_src          (req_src),
      .req_corner_bottom(req_corner_bottom),
      .ref_samples      (ref_samples),
      .ref_avail        (ref_avail),
      .room             (pool_room),
      .empty            (pool_empty),
      .taken_edges      (taken_edges),
      .taken_id         (taken_id),
      .taken_x4         (flight[taken_id].x4[2:0]),
      .taken_y4         (flight[taken_id].y4[2:0]),
      .taken_bottom     (taken.bottom),
      .taken_right      (taken.right),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .port_loop        (port_loop),
      .port_loop_slot   (port_loop_slot),
      .issue            (issue),
      .issue_req        (issue_req),
      .issue_id         (issue_id),
      .issue_refs       (issue_refs),
      .issue_avail      (issue_avail)
  );

  assign req_ready = rst_n && free_found && !req_blocked && pool_room;
  assign ref_valid = req_valid && req_ready;
  assign ref_req   = req;

  // Substitution on the way into the lane register
  logic [MaxRefs-1:0][SampleW-1:0] subst_refs;
  logic issue_splices;
  logic [LoopUnits-1:0] issue_unit_avail;

  tpz_ref_subst u_subst (
      .refs_in     (issue_refs),
      .avail_in    (issue_avail),
      .log2_size   (issue_req.log2),
      .bit_depth_10(bit_depth_10),
      .refs_out    (subst_refs)
  );

  // A 4x4 luma loop job goes out unsubstituted with one avail bit per unit,
  // because its spliced units are not known until the lane reads them
  always_comb begin
    issue_splices = issue_req.loop && issue_req.comp == CompY;
    issue_unit_avail[0] = issue_avail[0];
    issue_unit_avail[1] = issue_avail[4];
    issue_unit_avail[2] = issue_avail[8];
    issue_unit_avail[3] = issue_avail[9];
    issue_unit_avail[4] = issue_avail[13];
    for (int u = 0; u < LoopUnits; u++) begin
      if (issue_req.splice[u].take) issue_unit_avail[u] = 1'b1;
    end
  end

  // Lane registers
  assign job0.valid = job_valid[0];
  assign job0.job   = job_q[0];
  assign job1.valid = job_valid[1];
  assign job1.job   = job_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (issue && int'(issue_req.slot[0]) == l) job_valid[l] <= 1'b1;
        else if (job_ready[l]) job_valid[l] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (issue && int'(issue_req.slot[0]) == l) begin
        job_q[l].id        <= JobIdW'(issue_id);
        job_q[l].tag       <= tag;
        job_q[l].comp      <= issue_req.comp;
        job_q[l].x4        <= issue_req.x4;
        job_q[l].y4        <= issue_req.y4;
        job_q[l].log2_size <= issue_req.log2;
        job_q[l].mode      <= issue_req.mode;
        job_q[l].qp        <= qp;
        job_q[l].chain     <= issue_req.chain;
        job_q[l].scratch   <= issue_req.slot[1];
        job_q[l].ctu       <= ctu_half;
        job_q[l].loop      <= issue_req.loop;
        job_q[l].loop_slot <= issue_req.loop_slot;
        job_q[l].avail     <= issue_splices ? issue_unit_avail : '1;
        job_q[l].splice    <= issue_splices ? issue_req.splice : '0;
        job_q[l].refs      <= issue_splices ? issue_refs : subst_refs;
      end
    end
  end

  // Results, one a cycle, alternating when both lanes offer
  logic [NumLanes-1:0] res_valid;
  logic rr_lane;
  logic grant;

  assign res_valid = {result1.valid, result0.valid};
  assign grant = (res_valid == 2'b11) ? rr_lane : res_valid[1];
  assign take = res_valid != '0;
  assign result0.ready = !grant;
  assign result1.ready = grant;
  assign taken = grant ? result1.result : result0.result;

  always_ff @(posedge clk) begin
    if (!rst_n) rr_lane <= 1'b0;
    else if (take) rr_lane <= !grant;
  end

  // Flight table
  assign taken_id = FlightW'(taken.id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_busy <= '0;
    end else begin
      if (ref_valid) flight_busy[free_id] <= 1'b1;
      if (take) flight_busy[taken_id] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ref_valid) begin
      flight[free_id].cbf_idx   <= req.cbf_idx;
      flight[free_id].comp      <= req.comp;
      flight[free_id].slot      <= req.slot;
      flight[free_id].x4        <= req.x4;
      flight[free_id].y4        <= req.y4;
      flight[free_id].log2      <= req.log2;
      flight[free_id].loop      <= req.loop;
      flight[free_id].loop_slot <= req.loop_slot;
      flight[free_id].spec      <= req.spec;
    end
  end

  // Edges of every loop result, held by lane and loop slot. A speculative
  // job writes no map, and its held edges go to a map only on request.
  logic [NumLanes-1:0][LoopSlots-1:0][3:0][SampleW-1:0] held_bottom;
  logic [NumLanes-1:0][LoopSlots-1:0][3:0][SampleW-1:0] held_right;
  logic loop_edge_go;

  assign taken_edges = rst_n && take && !flight[taken_id].spec;
  assign loop_edge_ready = !taken_edges;
  assign loop_edge_go = loop_edge_valid && loop_edge_ready;

  always_ff @(posedge clk) begin
    if (take && flight[taken_id].loop) begin
      held_bottom[grant][flight[taken_id].loop_slot] <= taken.bottom[3:0];
      held_right[grant][flight[taken_id].loop_slot]  <= taken.right[3:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      done.cbf_idx   <= flight[taken_id].cbf_idx;
      done.comp      <= flight[taken_id].comp;
      done.slot      <= flight[taken_id].slot;
      done.loop      <= flight[taken_id].loop;
      done.loop_slot <= flight[taken_id].loop_slot;
      done.spec      <= flight[taken_id].spec;
      done.sse       <= taken.sse;
      done.rate      <= taken.rate;
      done.cbf       <= taken.cbf;
    end
  end

  // The edge maps register the edges and write them in the next cycle
  always_comb begin
    edge_valid = taken_edges || loop_edge_go;
    if (taken_edges) begin
      edge_map    = MapW'(flight[taken_id].slot);
      edge_comp   = flight[taken_id].comp;
      edge_x4     = flight[taken_id].x4;
      edge_y4     = flight[taken_id].y4;
      edge_log2   = flight[taken_id].log2;
      edge_bottom = taken.bottom;
      edge_right  = taken.right;
    end else begin
      edge_map = loop_edge_map;
      edge_comp = loop_edge_comp;
      edge_x4 = loop_edge_x4;
      edge_y4 = loop_edge_y4;
      edge_log2 = 3'd2;
      edge_bottom = '0;
      edge_right = '0;
      edge_bottom[3:0] = held_bottom[loop_edge_lane][loop_edge_slot];
      edge_right[3:0] = held_right[loop_edge_lane][loop_edge_slot];
    end
  end

  assign idle = flight_busy == '0 && pool_empty && job_valid == '0;

endmodule
