// Commits from the lanes' scratch buffers and loop stores into the final
// store. Commits wait in one queue in program order and go to their lane once
// no commit of the other lane that is still writing overlaps them.
module tpz_tree_commit
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
#(
    localparam int unsigned CommitDepth = 8,
    localparam int unsigned CommitPtrW  = $clog2(CommitDepth)
) (
    input logic clk,
    input logic rst_n,

    // Block of a job request, blocked while a commit still reads its words
    input  comp_e                 job_comp,
    input  logic  [          3:0] job_x4,
    input  logic  [          3:0] job_y4,
    input  logic  [          2:0] job_log2,
    input  logic  [          1:0] job_slot,
    input  logic                  job_loop,
    input  logic  [LoopSlotW-1:0] job_loop_slot,
    output logic                  job_blocked,

    tpz_commit_if.source commit0,
    tpz_commit_if.source commit1,

    input  logic    commit_req_valid,
    input  logic    commit_req_lane,
    input  commit_t commit_req,
    output logic    commit_req_ready,
    output logic    commits_idle
);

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
  region_t req_region;
  logic req_lane;
  logic req_buf;

  assign req_region = '{comp: job_comp, x4: job_x4, y4: job_y4, log2: job_log2};
  assign req_lane = job_slot[0];
  assign req_buf = job_slot[1];

  always_comb begin
    job_blocked = 1'b0;
    for (int q = 0; q < CommitDepth; q++) begin
      if (CommitPtrW'(q) < queue_count[CommitPtrW-1:0] || queue_count[CommitPtrW]) begin
        if (queue[q].lane == req_lane && queue[q].commit.from_loop && job_loop
            && queue[q].commit.loop_slot == job_loop_slot) begin
          job_blocked = 1'b1;
        end
        if (queue[q].lane == req_lane && !queue[q].commit.from_loop && !job_loop
            && queue[q].commit.scratch == req_buf && overlap(
                commit_region(
                    queue[q].commit.comp,
                    queue[q].commit.x4,
                    queue[q].commit.y4,
                    queue[q].commit.log2_size
                ),
                req_region
            )) begin
          job_blocked = 1'b1;
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (issued_busy[l][q] && l == int'(req_lane) && issued_loop[l][q] && job_loop
            && issued_loop_slot[l][q] == job_loop_slot) begin
          job_blocked = 1'b1;
        end
        if (issued_busy[l][q] && l == int'(req_lane) && !issued_loop[l][q] && !job_loop
            && issued_buf[l][q] == req_buf && overlap(
                issued[l][q], req_region
            )) begin
          job_blocked = 1'b1;
        end
      end
    end
  end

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
