// Configuration ring entries, their states and the queue of pushed tags.
// An entry is free, queued or in flight. A push writes the entry named by the
// caller and appends its tag to a four-deep queue, whose head is offered to
// tpz_fetch, and the handshake commits it. A release from tpz_out frees an
// in-flight entry and reports the picture ID it held.
module tpz_ctl_ring
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic push,
    input tag_t push_tag,
    input cfg_t push_cfg,

    output cfg_t                            entry      [RingDepth],
    output logic [           RingDepth-1:0] queued,
    output logic [           RingDepth-1:0] in_flight,
    output logic [$clog2(QueueDepth+1)-1:0] queue_count,

    output logic pic_valid,
    output tag_t pic_tag,
    input  logic pic_ready,

    input logic done_valid,
    input tag_t done_tag,

    output logic              released,
    output logic [PicIdW-1:0] released_pic_id
);

  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  tag_t queue[QueueDepth];
  logic [QueuePtrW-1:0] head;
  logic [QueuePtrW-1:0] tail;
  logic commit;
  logic [RingDepth-1:0] push_select;
  logic [RingDepth-1:0] commit_select;
  logic [RingDepth-1:0] release_select;

  // Entry selects
  assign commit = pic_valid && pic_ready;

  always_comb begin
    for (int unsigned e = 0; e < RingDepth; e++) begin
      push_select[e] = push && push_tag == tag_t'(e);
      commit_select[e] = commit && pic_tag == tag_t'(e);
      release_select[e] = done_valid && done_tag == tag_t'(e) && in_flight[e];
    end
  end

  // Entry states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      in_flight <= '0;
    end else begin
      queued <= (queued & ~commit_select) | push_select;
      in_flight <= (in_flight & ~release_select) | commit_select;
    end
  end

  // Entry contents
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < RingDepth; e++) begin
      if (push_select[e]) entry[e] <= push_cfg;
    end
  end

  // Tag queue
  assign tail = head + QueuePtrW'(queue_count);

  always_ff @(posedge clk) begin
    if (push) queue[tail] <= push_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      queue_count <= '0;
    end else begin
      if (commit) head <= head + 1'b1;
      queue_count <= queue_count + QueueCountW'(push) - QueueCountW'(commit);
    end
  end

  assign pic_valid = queue_count != '0;
  assign pic_tag   = queue[head];

  // Release report
  assign released  = |release_select;

  always_comb begin
    released_pic_id = '0;
    for (int unsigned e = 0; e < RingDepth; e++) begin
      if (release_select[e]) released_pic_id |= entry[e].pic_id;
    end
  end

endmodule
