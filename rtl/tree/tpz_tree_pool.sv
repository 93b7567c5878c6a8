// Gather stage and hold pool of the job issue. A request's references arrive
// one cycle after it was taken, and the request goes on from there unless some
// of its reference units are still to be written by a job in flight or its lane
// register is busy, in which case it waits in one of a few pool entries. Every
// stale unit is patched from its writer's result in the cycle after that result
// is taken, and one job a cycle leaves for its lane register.
module tpz_tree_pool
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned PoolSize   = 3,
    localparam int unsigned PoolCountW = $clog2(PoolSize + 1)
) (
    input logic clk,
    input logic rst_n,

    // Request taken, its stale units and their writers
    input  logic                             req_taken,
    input  req_t                             req,
    input  logic [ FlightW-1:0]              req_id,
    input  logic [RefUnits-1:0]              req_stale,
    input  logic [RefUnits-1:0][FlightW-1:0] req_src,
    input  logic                             req_corner_bottom,
    input  logic [ MaxRefs-1:0][SampleW-1:0] ref_samples,
    input  logic [ MaxRefs-1:0]              ref_avail,
    output logic                             room,
    output logic                             empty,

    // Edges of the result taken in this cycle, and the low bits of its block position
    input logic                            taken_edges,
    input logic [FlightW-1:0]              taken_id,
    input logic [        2:0]              taken_x4,
    input logic [        2:0]              taken_y4,
    input logic [       31:0][SampleW-1:0] taken_bottom,
    input logic [       31:0][SampleW-1:0] taken_right,

    // Lane registers
    input logic [NumLanes-1:0]                job_valid,
    input logic [NumLanes-1:0]                job_ready,
    input logic [NumLanes-1:0]                port_loop,
    input logic [NumLanes-1:0][LoopSlotW-1:0] port_loop_slot,

    // Job to a lane register
    output logic                            issue,
    output req_t                            issue_req,
    output logic [FlightW-1:0]              issue_id,
    output logic [MaxRefs-1:0][SampleW-1:0] issue_refs,
    output logic [MaxRefs-1:0]              issue_avail
);

  // Reference units of a request: left column top to bottom in 0 to 15, above
  // row left to right in 16 to 31, then the corner
  localparam int unsigned SideUnits = (RefUnits - 1) / 2;
  localparam int unsigned CornerUnit = 2 * SideUnits;

  // Samples 0 to 3 of a bottom row left to right, of a right column top to bottom
  typedef logic [3:0][SampleW-1:0] field_t;
  typedef field_t [7:0] edge_t;

  typedef struct packed {
    field_t [SideUnits-1:0] left;
    field_t [SideUnits-1:0] above;
    sample_t corner;
  } units_t;

  // Writer of every stale unit, and which edge of its writer the corner is on
  typedef struct packed {
    logic [RefUnits-1:0][FlightW-1:0] src;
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

  // A later loop job must not pass an earlier one it splices from
  /* verilator lint_off UNUSEDSIGNAL */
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

  // Edges of the result taken in the previous cycle, for the units that missed them
  logic returned_valid;
  logic [FlightW-1:0] returned_id;
  logic [2:0] returned_x4;
  logic [2:0] returned_y4;
  edge_t returned_bottom;
  edge_t returned_right;

  always_ff @(posedge clk) begin
    if (!rst_n) returned_valid <= 1'b0;
    else returned_valid <= taken_edges;
  end

  always_ff @(posedge clk) begin
    if (taken_edges) begin
      returned_id     <= taken_id;
      returned_x4     <= taken_x4;
      returned_y4     <= taken_y4;
      returned_bottom <= taken_bottom;
      returned_right  <= taken_right;
    end
  end

  function automatic logic [RefUnits-1:0] returned_hits(
      input logic [RefUnits-1:0] stale, input logic [RefUnits-1:0][FlightW-1:0] src,
      input logic valid, input logic [FlightW-1:0] id);
    logic [RefUnits-1:0] hits;
    for (int u = 0; u < RefUnits; u++) hits[u] = stale[u] && valid && src[u] == id;
    return hits;
  endfunction

  // Rotate the eight chunks of an edge so that chunk k + shift lands in k
  function automatic edge_t rotate(input edge_t chunks, input logic [2:0] shift);
    edge_t rotated;
    rotated = chunks;
    if (shift[0]) rotated = {rotated[0], rotated[7:1]};
    if (shift[1]) rotated = {rotated[1:0], rotated[7:2]};
    if (shift[2]) rotated = {rotated[3:0], rotated[7:4]};
    return rotated;
  endfunction

  // A stale unit takes the chunk of its writer's edge at the unit's offset from
  // the writer's first row or column. Every unit of one side that a result
  // writes has that offset modulo eight, so we rotate each edge once per request,
  // and unit j then takes chunk j mod 8 and the corner chunk 7.
  function automatic units_t patch(input units_t unit_refs, input logic [RefUnits-1:0] hits,
                                   input logic corner_bottom, input logic [2:0] shift_x,
                                   input logic [2:0] shift_y, input edge_t bottom,
                                   input edge_t right);
    units_t patched;
    edge_t  above_edge;
    edge_t  left_edge;
    patched = unit_refs;
    above_edge = rotate(bottom, shift_x);
    left_edge = rotate(right, shift_y);
    for (int j = 0; j < SideUnits; j++) begin
      if (hits[j]) patched.left[j] = left_edge[j%8];
      if (hits[SideUnits+j]) patched.above[j] = above_edge[j%8];
    end
    if (hits[CornerUnit]) patched.corner = corner_bottom ? above_edge[7][3] : left_edge[7][3];
    return patched;
  endfunction

  // Gather stage and pool entries
  logic gather_valid;
  // Only the lane, buffer, block, loop and splice fields are used past the request
  /* verilator lint_off UNUSEDSIGNAL */
  req_t gather_req;
  req_t [PoolSize-1:0] pool_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FlightW-1:0] gather_id;
  logic [RefUnits-1:0] gather_stale;
  source_t gather_source;
  logic [RefUnits-1:0] gather_hits;
  units_t gather_units;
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
  logic [PoolSize-1:0] pool_pick;
  logic [PoolSize-1:0] pool_alloc;
  logic [PoolCountW-1:0] pool_free;

  // Issue choice. A lane's ready comes late in the cycle from tpz_rdo, so we
  // work the choice out for all four values of the lanes' free bits and select
  // with the real ones last. A splicing job also waits while its source sits
  // on a lane port and is not taken, which is the same as that lane not free.
  localparam int unsigned FreeCases = 1 << NumLanes;

  logic [NumLanes-1:0] lane_free;
  logic [PoolSize-1:0] pool_lane;
  logic [PoolSize-1:0] pool_waiting;
  logic [PoolSize-1:0][NumLanes-1:0] pool_on_port;
  logic gather_waiting;
  logic [NumLanes-1:0] gather_on_port;
  logic [FreeCases-1:0][PoolSize-1:0] pick_case;
  logic [FreeCases-1:0] direct_case;
  logic [FreeCases-1:0] room_case;

  assign lane_free = ~job_valid | job_ready;

  always_comb begin
    for (int e = 0; e < PoolSize; e++) begin
      logic behind;
      behind = 1'b0;
      for (int o = 0; o < PoolSize; o++) begin
        if (pool_valid[o] && pool_older[e][o] && pool_req[o].loop && splices_from(
                pool_req[e], pool_req[o].slot[0], pool_req[o].loop_slot
            )) begin
          behind = 1'b1;
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        pool_on_port[e][l] = port_loop[l] && splices_from(pool_req[e], 1'(l), port_loop_slot[l]);
      end
      pool_lane[e] = pool_req[e].slot[0];
      pool_hits[e] = returned_hits(pool_stale[e], pool_source[e].src, returned_valid, returned_id);
      pool_patched[e] = patch(
        pool_units[e],
        pool_hits[e],
        pool_source[e].corner_bottom,
        pool_req[e].x4[2:0] - returned_x4,
        pool_req[e].y4[2:0] - returned_y4,
        returned_bottom,
        returned_right
      );
      pool_waiting[e] = pool_valid[e] && (pool_stale[e] & ~pool_hits[e]) == '0 && !behind;
    end
  end

  always_comb begin
    logic behind;
    behind = 1'b0;
    for (int o = 0; o < PoolSize; o++) begin
      if (pool_valid[o] && pool_req[o].loop && splices_from(
              gather_req, pool_req[o].slot[0], pool_req[o].loop_slot
          )) begin
        behind = 1'b1;
      end
    end
    for (int l = 0; l < NumLanes; l++) begin
      gather_on_port[l] = port_loop[l] && splices_from(gather_req, 1'(l), port_loop_slot[l]);
    end
    gather_hits = returned_hits(gather_stale, gather_source.src, returned_valid, returned_id);
    gather_units = to_units(ref_samples, gather_req.log2);
    gather_units = patch(
      gather_units,
      gather_hits,
      gather_source.corner_bottom,
      gather_req.x4[2:0] - returned_x4,
      gather_req.y4[2:0] - returned_y4,
      returned_bottom,
      returned_right
    );
    gather_waiting = gather_valid && (gather_stale & ~gather_hits) == '0 && !behind;
  end

  // The oldest pool entry that is complete and whose lane is free goes first,
  // else the gathered request
  always_comb begin
    for (int free = 0; free < FreeCases; free++) begin
      logic [NumLanes-1:0] free_lanes;
      logic [PoolSize-1:0] eligible;
      logic gather_eligible;
      free_lanes = NumLanes'(free);
      for (int e = 0; e < PoolSize; e++) begin
        eligible[e] = pool_waiting[e] && free_lanes[pool_lane[e]]
            && (pool_on_port[e] & ~free_lanes) == '0;
      end
      for (int e = 0; e < PoolSize; e++) begin
        pick_case[free][e] = eligible[e] && (eligible & pool_older[e]) == '0;
      end
      gather_eligible = gather_waiting && free_lanes[gather_req.slot[0]]
          && (gather_on_port & ~free_lanes) == '0;
      direct_case[free] = gather_eligible && pick_case[free] == '0;
      room_case[free] = pool_free > PoolCountW'(gather_valid && !direct_case[free]);
    end
  end

  assign pool_pick      = pick_case[lane_free];
  assign gather_direct  = direct_case[lane_free];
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

  assign room  = room_case[lane_free];
  assign empty = !gather_valid && pool_valid == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) gather_valid <= 1'b0;
    else gather_valid <= req_taken;
  end

  // The gather stage loads in every cycle and means something only after a taken request
  always_ff @(posedge clk) begin
    gather_req                  <= req;
    gather_id                   <= req_id;
    gather_stale                <= req_stale;
    gather_source.src           <= req_src;
    gather_source.corner_bottom <= req_corner_bottom;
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

  // Issue. A gathered request whose last writer returned in the request cycle
  // is patched on its way to the lane, like a pool entry.
  logic   from_pool;
  units_t pick_units;

  assign from_pool = pool_pick != '0;
  assign issue = from_pool || gather_direct;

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
    issue_refs = to_refs(pick_units, issue_req.log2);
  end

endmodule
