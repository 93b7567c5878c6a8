// Job issue to the two RDO lanes, result return and scratch-to-store commits.
// A request reads its references from the edge maps and goes to its lane's
// register in the next cycle. When a job still in flight writes one of its
// reference units, the request waits in a small pool instead, and the unit is
// patched from that job's result in the cycle after the result is taken, so
// the dependent job reaches the lane port two cycles after the result.
module tpz_tree_lanes
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned Flights = 1 << FlightW,
    localparam int unsigned PoolSize = 3,
    localparam int unsigned PoolCountW = $clog2(PoolSize + 1)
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
    input  logic                 loop_edge_valid,
    input  logic                 loop_edge_lane,
    input  logic [LoopSlotW-1:0] loop_edge_slot,
    input  logic [     MapW-1:0] loop_edge_map,
    input  logic [          3:0] loop_edge_x4,
    input  logic [          3:0] loop_edge_y4,
    output logic                 loop_edge_ready,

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

  // Samples 0 to 3 of a bottom row left to right, of a right column top to bottom
  typedef logic [3:0][SampleW-1:0] field_t;

  typedef struct packed {
    field_t [SideUnits-1:0] left;
    field_t [SideUnits-1:0] above;
    sample_t corner;
  } units_t;

  // Writer of every stale unit and the chunk of its result's edge that holds it
  typedef struct packed {
    logic [RefUnits-1:0][FlightW-1:0] src;
    logic [RefUnits-1:0][2:0] chunk;
    logic corner_bottom;
  } source_t;

  function automatic units_t to_units(input logic [MaxRefs-1:0][SampleW-1:0] refs,
                                      input logic [2:0] log2);
    units_t unit_refs;
    unit_refs = '0;
    for (int size = 2; size <= 5; size++) begin
      if (int'(log2) == size) begin
        for (int j = 0; j < (2 << (size - 2)); j++) begin
          for (int s = 0; s < 4; s++) begin
            unit_refs.left[j][s]  = refs[(2<<size)-1-4*j-s];
            unit_refs.above[j][s] = refs[(2<<size)+1+4*j+s];
          end
        end
        unit_refs.corner = refs[2<<size];
      end
    end
    return unit_refs;
  endfunction

  function automatic logic [MaxRefs-1:0][SampleW-1:0] to_refs(input units_t unit_refs,
                                                              input logic [2:0] log2);
    logic [MaxRefs-1:0][SampleW-1:0] refs;
    refs = '0;
    for (int size = 2; size <= 5; size++) begin
      if (int'(log2) == size) begin
        for (int j = 0; j < (2 << (size - 2)); j++) begin
          for (int s = 0; s < 4; s++) begin
            refs[(2<<size)-1-4*j-s] = unit_refs.left[j][s];
            refs[(2<<size)+1+4*j+s] = unit_refs.above[j][s];
          end
        end
        refs[2<<size] = unit_refs.corner;
      end
    end
    return refs;
  endfunction

  function automatic logic in_block(input logic [4:0] ux, input logic [4:0] uy,
                                    input logic [3:0] x4, input logic [3:0] y4,
                                    input logic [2:0] log2);
    logic [4:0] span;
    span = 5'd1 << (log2 - 3'd2);
    return ux >= {1'b0, x4} && ux < {1'b0, x4} + span && uy >= {1'b0, y4} && uy < {1'b0, y4} + span;
  endfunction

  // The two functions below read a few fields of a request
  /* verilator lint_off UNUSEDSIGNAL */

  // Map a unit is read from, as the edge maps choose it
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

  // A later loop job must not pass an earlier one it splices from
  function automatic logic splices_from(input req_t later, input logic lane,
                                        input logic [LoopSlotW-1:0] loop_slot);
    logic found;
    found = 1'b0;
    for (int u = 0; u < LoopUnits; u++) begin
      if (later.loop && later.comp == CompY && later.splice[u].take && later.splice[u].lane == lane
          && later.splice[u].slot == loop_slot) begin
        found = 1'b1;
      end
    end
    return found;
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
  source_t req_source;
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

    req_stale  = '0;
    req_source = '0;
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
          req_double = req_double || req_stale[u];
          req_stale[u] = 1'b1;
          req_source.src[u] = FlightW'(f);
          if (u < SideUnits || u == CornerUnit && !on_bottom) begin
            req_source.chunk[u] = 3'(row - first_row[f]);
          end else begin
            req_source.chunk[u] = 3'(col - first_col[f]);
          end
          if (u == CornerUnit) req_source.corner_bottom = on_bottom;
        end
      end
    end
  end

  // Edges of the result taken in the previous cycle, for the units that missed them
  logic returned_valid;
  logic [FlightW-1:0] returned_id;
  field_t [7:0] returned_bottom;
  field_t [7:0] returned_right;

  function automatic logic [RefUnits-1:0] returned_hits(
      input logic [RefUnits-1:0] stale, input logic [RefUnits-1:0][FlightW-1:0] src,
      input logic valid, input logic [FlightW-1:0] id);
    logic [RefUnits-1:0] hits;
    for (int u = 0; u < RefUnits; u++) hits[u] = stale[u] && valid && src[u] == id;
    return hits;
  endfunction

  function automatic units_t patch(input units_t unit_refs, input logic [RefUnits-1:0] hits,
                                   input logic [RefUnits-1:0][2:0] chunk, input logic corner_bottom,
                                   input field_t [7:0] bottom, input field_t [7:0] right);
    units_t patched;
    patched = unit_refs;
    for (int j = 0; j < SideUnits; j++) begin
      if (hits[j]) patched.left[j] = right[chunk[j]];
      if (hits[SideUnits+j]) patched.above[j] = bottom[chunk[SideUnits+j]];
    end
    if (hits[CornerUnit]) begin
      patched.corner = corner_bottom ? bottom[chunk[CornerUnit]][3] : right[chunk[CornerUnit]][3];
    end
    return patched;
  endfunction

  // Request and gather stages. The maps return the samples in the cycle after
  // the request, and the job goes from there to its lane register unless it
  // has stale units or its lane is busy, in which case it waits in the pool.
  logic gather_valid;
  // Only the lane, buffer, block, loop and splice fields are used past the request
  /* verilator lint_off UNUSEDSIGNAL */
  req_t gather_req;
  req_t [PoolSize-1:0] pool_req;
  req_t issue_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FlightW-1:0] gather_id;
  logic [RefUnits-1:0] gather_stale;
  source_t gather_source;
  logic [RefUnits-1:0] gather_hits;
  units_t gather_units;
  logic gather_eligible;
  logic gather_direct;
  logic gather_to_pool;

  logic [PoolSize-1:0] pool_valid;
  logic [PoolSize-1:0][FlightW-1:0] pool_id;
  units_t [PoolSize-1:0] pool_units;
  logic [PoolSize-1:0][MaxRefs-1:0] pool_avail;
  logic [PoolSize-1:0][RefUnits-1:0] pool_stale;
  source_t [PoolSize-1:0] pool_source;
  // Entry o came before entry e when pool_older[e][o] is set
  logic [PoolSize-1:0][PoolSize-1:0] pool_older;
  logic [PoolSize-1:0][RefUnits-1:0] pool_hits;
  units_t [PoolSize-1:0] pool_patched;
  logic [PoolSize-1:0] pool_eligible;
  logic [PoolSize-1:0] pool_pick;
  logic [PoolSize-1:0] pool_alloc;
  logic [PoolCountW-1:0] pool_free;

  logic [NumLanes-1:0] job_valid;
  logic [NumLanes-1:0] job_ready;
  logic [NumLanes-1:0] lane_free;
  job_t job_q[NumLanes];

  assign job_ready = {job1.ready, job0.ready};
  assign lane_free = ~job_valid | job_ready;

  // A splice source still waiting on its lane port holds the splicing job back
  function automatic logic source_offered(
      input req_t later, input logic [NumLanes-1:0] valid, input logic [NumLanes-1:0] ready,
      input logic [NumLanes-1:0] loop, input logic [NumLanes-1:0][LoopSlotW-1:0] loop_slot);
    logic found;
    found = 1'b0;
    for (int l = 0; l < NumLanes; l++) begin
      if (valid[l] && !ready[l] && loop[l] && splices_from(later, 1'(l), loop_slot[l])) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic [NumLanes-1:0] port_loop;
  logic [NumLanes-1:0][LoopSlotW-1:0] port_loop_slot;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      port_loop[l] = job_q[l].loop;
      port_loop_slot[l] = job_q[l].loop_slot;
    end
  end

  // Issue choice: the oldest pool entry that is complete and whose lane is
  // free, else the gathered request
  always_comb begin
    for (int e = 0; e < PoolSize; e++) begin
      logic behind;
      behind = source_offered(pool_req[e], job_valid, job_ready, port_loop, port_loop_slot);
      for (int o = 0; o < PoolSize; o++) begin
        if (pool_valid[o] && pool_older[e][o] && pool_req[o].loop && splices_from(
                pool_req[e], pool_req[o].slot[0], pool_req[o].loop_slot
            )) begin
          behind = 1'b1;
        end
      end
      pool_hits[e] = returned_hits(pool_stale[e], pool_source[e].src, returned_valid, returned_id);
      pool_patched[e] = patch(
        pool_units[e],
        pool_hits[e],
        pool_source[e].chunk,
        pool_source[e].corner_bottom,
        returned_bottom,
        returned_right
      );
      pool_eligible[e] = pool_valid[e] && (pool_stale[e] & ~pool_hits[e]) == '0
          && lane_free[pool_req[e].slot[0]] && !behind;
    end
    for (int e = 0; e < PoolSize; e++) begin
      pool_pick[e] = pool_eligible[e] && (pool_eligible & pool_older[e]) == '0;
    end
  end

  always_comb begin
    logic behind;
    behind = source_offered(gather_req, job_valid, job_ready, port_loop, port_loop_slot);
    for (int o = 0; o < PoolSize; o++) begin
      if (pool_valid[o] && pool_req[o].loop && splices_from(
              gather_req, pool_req[o].slot[0], pool_req[o].loop_slot
          )) begin
        behind = 1'b1;
      end
    end
    gather_hits = returned_hits(gather_stale, gather_source.src, returned_valid, returned_id);
    gather_units = to_units(ref_samples, gather_req.log2);
    gather_units = patch(
      gather_units,
      gather_hits,
      gather_source.chunk,
      gather_source.corner_bottom,
      returned_bottom,
      returned_right
    );
    gather_eligible = gather_valid && (gather_stale & ~gather_hits) == '0
        && lane_free[gather_req.slot[0]] && !behind;
  end

  assign gather_direct  = gather_eligible && pool_pick == '0;
  assign gather_to_pool = gather_valid && !gather_direct;

  always_comb begin
    pool_alloc = '0;
    for (int e = PoolSize - 1; e >= 0; e--) begin
      if (!pool_valid[e]) pool_alloc = PoolSize'(1) << e;
    end
    if (!gather_to_pool) pool_alloc = '0;
  end

  // A request is taken only if the pool will have room for it, because the
  // samples are never read twice
  always_comb begin
    pool_free = '0;
    for (int e = 0; e < PoolSize; e++) pool_free = pool_free + PoolCountW'(!pool_valid[e]);
  end

  assign req_ready = rst_n && free_found && !req_blocked && pool_free > PoolCountW'(gather_to_pool);
  assign ref_valid = req_valid && req_ready;
  assign ref_req = req;

  always_ff @(posedge clk) begin
    if (!rst_n) gather_valid <= 1'b0;
    else gather_valid <= ref_valid;
  end

  always_ff @(posedge clk) begin
    if (ref_valid) begin
      gather_req    <= req;
      gather_id     <= free_id;
      gather_stale  <= req_stale;
      gather_source <= req_source;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_valid <= '0;
      pool_older <= '0;
    end else begin
      pool_valid <= (pool_valid & ~pool_pick) | pool_alloc;
      for (int e = 0; e < PoolSize; e++) begin
        for (int o = 0; o < PoolSize; o++) begin
          if (pool_alloc[e]) pool_older[e][o] <= pool_valid[o] && !pool_pick[o];
          else if (pool_alloc[o]) pool_older[e][o] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PoolSize; e++) begin
      if (pool_alloc[e]) begin
        pool_req[e]    <= gather_req;
        pool_id[e]     <= gather_id;
        pool_units[e]  <= gather_units;
        pool_avail[e]  <= ref_avail;
        pool_stale[e]  <= gather_stale & ~gather_hits;
        pool_source[e] <= gather_source;
      end else begin
        pool_units[e] <= pool_patched[e];
        pool_stale[e] <= pool_stale[e] & ~pool_hits[e];
      end
    end
  end

  // Issue, with substitution on the way into the lane register
  logic issue;
  logic from_pool;
  logic [FlightW-1:0] issue_id;
  units_t pick_units;
  logic [MaxRefs-1:0][SampleW-1:0] issue_refs;
  logic [MaxRefs-1:0] issue_avail;
  logic [MaxRefs-1:0][SampleW-1:0] subst_refs;
  logic issue_splices;
  logic [LoopUnits-1:0] issue_unit_avail;

  assign from_pool = pool_pick != '0;
  assign issue = from_pool || gather_direct;

  // A gathered request whose last writer returned in the request cycle is
  // patched on its way to the lane, like a pool entry
  always_comb begin
    issue_req   = gather_req;
    issue_id    = gather_id;
    issue_avail = ref_avail;
    pick_units  = gather_units;
    for (int e = 0; e < PoolSize; e++) begin
      if (pool_pick[e]) begin
        issue_req   = pool_req[e];
        issue_id    = pool_id[e];
        issue_avail = pool_avail[e];
        pick_units  = pool_patched[e];
      end
    end
    issue_refs = from_pool || gather_hits != '0 ? to_refs(pick_units, issue_req.log2) : ref_samples;
  end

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
  logic take;
  result_t taken;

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
  logic [FlightW-1:0] taken_id;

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
  logic taken_edges;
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
      returned_valid <= 1'b0;
    end else begin
      done_valid <= take;
      returned_valid <= taken_edges;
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
    if (taken_edges) begin
      returned_id     <= taken_id;
      returned_bottom <= taken.bottom;
      returned_right  <= taken.right;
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
      edge_comp = CompY;
      edge_x4 = loop_edge_x4;
      edge_y4 = loop_edge_y4;
      edge_log2 = 3'd2;
      edge_bottom = '0;
      edge_right = '0;
      edge_bottom[3:0] = held_bottom[loop_edge_lane][loop_edge_slot];
      edge_right[3:0] = held_right[loop_edge_lane][loop_edge_slot];
    end
  end

  assign idle = flight_busy == '0 && !gather_valid && pool_valid == '0 && job_valid == '0;

endmodule
