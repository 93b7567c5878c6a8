// Job issue to the two RDO lanes, result return and scratch-to-store commits.
// A job request fetches its references from the edge maps, waits in a short
// queue and is substituted on its way into its lane's register. Its bookkeeping stays in a small table under
// the job ID, so results may come back in any order. Commits wait in one queue
// in program order and go to their lane once no commit of the other lane that
// is still writing overlaps them.
module tpz_tree_lanes
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned Flights = 1 << FlightW,
    localparam int unsigned CommitDepth = 8,
    localparam int unsigned CommitPtrW = $clog2(CommitDepth)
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

    // Edges of a finished job into its slot map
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

  // Commit queue in program order, then the issued commits of each lane
  typedef struct packed {
    logic lane;
    commit_t commit;
  } queued_t;

  queued_t queue[CommitDepth];
  logic [CommitPtrW:0] queue_count;
  region_t issued[NumLanes][CommitDepth];
  logic [NumLanes-1:0][CommitDepth-1:0] issued_busy;
  logic [NumLanes-1:0][CommitDepth-1:0] issued_buf;
  logic [NumLanes-1:0][CommitDepth-1:0] issued_loop;
  logic [NumLanes-1:0][CommitDepth-1:0][LoopSlotW-1:0] issued_loop_slot;
  logic [NumLanes-1:0][CommitPtrW-1:0] issued_head;
  logic [NumLanes-1:0][CommitPtrW-1:0] issued_tail;

  function automatic region_t commit_region(input comp_e comp, input logic [3:0] x4,
                                            input logic [3:0] y4, input logic [2:0] log2);
    region_t region;
    region.comp = comp;
    region.x4   = x4;
    region.y4   = y4;
    region.log2 = log2;
    return region;
  endfunction

  // A job may not write scratch words or a loop slot that a commit of its lane
  // still reads
  logic req_blocked;
  region_t req_region;
  logic req_lane;
  logic req_buf;

  assign req_region = '{comp: req.comp, x4: req.x4, y4: req.y4, log2: req.log2};
  assign req_lane = req.slot[0];
  assign req_buf = req.slot[1];

  always_comb begin
    req_blocked = 1'b0;
    for (int q = 0; q < CommitDepth; q++) begin
      if (CommitPtrW'(q) < queue_count[CommitPtrW-1:0] || queue_count[CommitPtrW]) begin
        if (queue[q].lane == req_lane && queue[q].commit.from_loop && req.loop
            && queue[q].commit.loop_slot == req.loop_slot) begin
          req_blocked = 1'b1;
        end
        if (queue[q].lane == req_lane && !queue[q].commit.from_loop && !req.loop
            && queue[q].commit.scratch == req_buf && overlap(
                commit_region(
                    queue[q].commit.comp,
                    queue[q].commit.x4,
                    queue[q].commit.y4,
                    queue[q].commit.log2_size
                ),
                req_region
            )) begin
          req_blocked = 1'b1;
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (issued_busy[l][q] && l == int'(req_lane) && issued_loop[l][q] && req.loop
            && issued_loop_slot[l][q] == req.loop_slot) begin
          req_blocked = 1'b1;
        end
        if (issued_busy[l][q] && l == int'(req_lane) && !issued_loop[l][q] && !req.loop
            && issued_buf[l][q] == req_buf && overlap(
                issued[l][q], req_region
            )) begin
          req_blocked = 1'b1;
        end
      end
    end
  end

  // Request pipeline. The edge maps pick each unit's source in the request
  // cycle and return the samples in the next (gather stage), and the job then
  // waits in a two-entry queue for its lane. A request is taken only if the
  // queue can take it, because the samples are never read twice.
  typedef struct packed {
    req_t req;
    logic [FlightW-1:0] id;
    logic [MaxRefs-1:0][SampleW-1:0] refs;
    logic [MaxRefs-1:0] avail;
  } staged_t;

  logic gather_valid;
  req_t gather_req;
  logic [FlightW-1:0] gather_id;
  staged_t staged[2];
  logic [1:0] staged_count;
  logic stage_valid;
  // Only the lane, buffer and block fields of the held request go to the lane
  /* verilator lint_off UNUSEDSIGNAL */
  req_t stage_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FlightW-1:0] stage_id;
  logic [NumLanes-1:0] job_valid;
  logic [NumLanes-1:0] job_ready;
  logic stage_move;
  logic [1:0] staged_next;
  logic [MaxRefs-1:0][SampleW-1:0] subst_refs;
  logic stage_splices;
  logic [LoopUnits-1:0] stage_avail;

  assign stage_valid = staged_count != '0;
  assign stage_req = staged[0].req;
  assign stage_id = staged[0].id;
  assign job_ready = {job1.ready, job0.ready};
  assign stage_move = stage_valid && (!job_valid[stage_req.slot[0]] || job_ready[stage_req.slot[0]]);
  assign staged_next = staged_count + 2'(gather_valid) - 2'(stage_move);
  assign req_ready = rst_n && free_found && !req_blocked && staged_next <= 2'd1;
  assign ref_valid = req_valid && req_ready;
  assign ref_req = req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gather_valid <= 1'b0;
      staged_count <= '0;
    end else begin
      gather_valid <= ref_valid;
      staged_count <= staged_next;
    end
  end

  always_ff @(posedge clk) begin
    if (ref_valid) begin
      gather_req <= req;
      gather_id  <= free_id;
    end
    if (stage_move) staged[0] <= staged[1];
    if (gather_valid) begin
      staged[1'(staged_count-2'(stage_move))] <= '{
          req: gather_req,
          id: gather_id,
          refs: ref_samples,
          avail: ref_avail
      };
    end
  end

  tpz_ref_subst u_subst (
      .refs_in     (staged[0].refs),
      .avail_in    (staged[0].avail),
      .log2_size   (stage_req.log2),
      .bit_depth_10(bit_depth_10),
      .refs_out    (subst_refs)
  );

  // A 4x4 luma loop job goes out unsubstituted with one avail bit per unit,
  // because its spliced units are not known until the lane reads them
  always_comb begin
    stage_splices = stage_req.loop && stage_req.comp == CompY;
    stage_avail[0] = staged[0].avail[0];
    stage_avail[1] = staged[0].avail[4];
    stage_avail[2] = staged[0].avail[8];
    stage_avail[3] = staged[0].avail[9];
    stage_avail[4] = staged[0].avail[13];
    for (int u = 0; u < LoopUnits; u++) begin
      if (stage_req.splice[u].take) stage_avail[u] = 1'b1;
    end
  end

  // Lane registers
  job_t job_q[NumLanes];

  assign job0.valid = job_valid[0];
  assign job0.job   = job_q[0];
  assign job1.valid = job_valid[1];
  assign job1.job   = job_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (stage_move && int'(stage_req.slot[0]) == l) job_valid[l] <= 1'b1;
        else if (job_ready[l]) job_valid[l] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (stage_move && int'(stage_req.slot[0]) == l) begin
        job_q[l].id        <= JobIdW'(stage_id);
        job_q[l].tag       <= tag;
        job_q[l].comp      <= stage_req.comp;
        job_q[l].x4        <= stage_req.x4;
        job_q[l].y4        <= stage_req.y4;
        job_q[l].log2_size <= stage_req.log2;
        job_q[l].mode      <= stage_req.mode;
        job_q[l].qp        <= qp;
        job_q[l].chain     <= stage_req.chain;
        job_q[l].scratch   <= stage_req.slot[1];
        job_q[l].ctu       <= ctu_half;
        job_q[l].loop      <= stage_req.loop;
        job_q[l].loop_slot <= stage_req.loop_slot;
        job_q[l].avail     <= stage_splices ? stage_avail : '1;
        job_q[l].splice    <= stage_splices ? stage_req.splice : '0;
        job_q[l].refs      <= stage_splices ? staged[0].refs : subst_refs;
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
      flight[free_id].cbf_idx <= req.cbf_idx;
      flight[free_id].comp    <= req.comp;
      flight[free_id].slot    <= req.slot;
      flight[free_id].x4      <= req.x4;
      flight[free_id].y4      <= req.y4;
      flight[free_id].log2    <= req.log2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      edge_valid <= 1'b0;
    end else begin
      done_valid <= take;
      edge_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      done.cbf_idx <= flight[taken_id].cbf_idx;
      done.comp    <= flight[taken_id].comp;
      done.slot    <= flight[taken_id].slot;
      done.sse     <= taken.sse;
      done.rate    <= taken.rate;
      done.cbf     <= taken.cbf;
      edge_map     <= MapW'(flight[taken_id].slot);
      edge_comp    <= flight[taken_id].comp;
      edge_x4      <= flight[taken_id].x4;
      edge_y4      <= flight[taken_id].y4;
      edge_log2    <= flight[taken_id].log2;
      edge_bottom  <= taken.bottom;
      edge_right   <= taken.right;
    end
  end

  assign idle = flight_busy == '0 && !gather_valid && !stage_valid && job_valid == '0;

  // Commit dispatch
  logic head_valid;
  queued_t head;
  logic head_blocked;
  logic dispatch;
  logic [NumLanes-1:0] commit_valid;
  logic [NumLanes-1:0] commit_ready;
  logic [NumLanes-1:0] commit_done;
  commit_t commit_q[NumLanes];

  region_t head_region;

  assign head_valid = queue_count != '0;
  assign head = queue[0];
  assign head_region = commit_region(
      head.commit.comp, head.commit.x4, head.commit.y4, head.commit.log2_size
  );
  assign commit_ready = {commit1.ready, commit0.ready};
  assign commit_done = {commit1.done, commit0.done};

  always_comb begin
    head_blocked = commit_valid[head.lane];
    for (int q = 0; q < CommitDepth; q++) begin
      if (issued_busy[!head.lane][q] && overlap(issued[!head.lane][q], head_region)) begin
        head_blocked = 1'b1;
      end
    end
    if (issued_busy[head.lane][issued_tail[head.lane]]) head_blocked = 1'b1;
  end

  assign dispatch = head_valid && !head_blocked;
  assign commit_req_ready = rst_n && (queue_count != CommitDepth[CommitPtrW:0] || dispatch);
  assign commits_idle = queue_count == '0 && issued_busy == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + {CommitPtrW'(0), commit_req_valid && commit_req_ready} - {CommitPtrW'(0), dispatch};
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < CommitDepth; q++) begin
      logic [CommitPtrW-1:0] slot;
      slot = queue_count[CommitPtrW-1:0] - CommitPtrW'(dispatch);
      if (dispatch && q < CommitDepth - 1) queue[q] <= queue[q+1];
      if (commit_req_valid && commit_req_ready && CommitPtrW'(q) == slot) begin
        queue[q] <= '{lane: commit_req_lane, commit: commit_req};
      end
    end
  end

  // Issued commits per lane, retired in order by done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_busy  <= '0;
      issued_head  <= '0;
      issued_tail  <= '0;
      commit_valid <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (commit_valid[l] && commit_ready[l]) commit_valid[l] <= 1'b0;
        if (dispatch && int'(head.lane) == l) begin
          commit_valid[l] <= 1'b1;
          issued_busy[l][issued_tail[l]] <= 1'b1;
          issued_tail[l] <= issued_tail[l] + 1'b1;
        end
        if (commit_done[l]) begin
          issued_busy[l][issued_head[l]] <= 1'b0;
          issued_head[l] <= issued_head[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (dispatch && int'(head.lane) == l) begin
        commit_q[l] <= head.commit;
        issued[l][issued_tail[l]] <= head_region;
        issued_buf[l][issued_tail[l]] <= head.commit.scratch;
        issued_loop[l][issued_tail[l]] <= head.commit.from_loop;
        issued_loop_slot[l][issued_tail[l]] <= head.commit.loop_slot;
      end
    end
  end

  assign commit0.valid  = commit_valid[0];
  assign commit0.commit = commit_q[0];
  assign commit1.valid  = commit_valid[1];
  assign commit1.commit = commit_q[1];

endmodule
