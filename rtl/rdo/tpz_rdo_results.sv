// Result port of a lane. Block results leave in the order they finish, ahead of
// loop results, and a result that is not taken keeps the port until it is.
module tpz_rdo_results
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                done,
    input  ctx_t                done_ctx,
    input  result_t             finished,
    input  logic                loop_valid,
    input  result_t             loop_result,
    output logic                loop_pop,
    output logic                pop,
    output ctx_t                pop_ctx,
           tpz_result_if.source result
);

  // Queue of finished results. A result that finds the queue empty and
  // the port free goes out in the cycle it is finished and is held in direct_q
  // if the port stalls. Otherwise it waits in the queue, whose next entry is read
  // while the current one is taken, so the port can move one a cycle.
  localparam int unsigned QueueW = $clog2(CtxDepth);
  localparam int unsigned QueueCountW = $clog2(CtxDepth + 1);

  result_t queued;
  result_t direct_q;
  logic direct_sel;
  logic held;
  logic [QueueW-1:0] queue_write;
  logic [QueueW-1:0] queue_read;
  logic [QueueCountW-1:0] queue_count;
  ctx_t ctx_queue[CtxDepth];
  logic [QueueW-1:0] done_write;
  logic [QueueW-1:0] done_read;
  logic fetch;
  logic pass;
  logic direct;
  logic block_valid;
  result_t block_result;

  tpz_ram_1r1w #(
      .Depth(CtxDepth),
      .Width($bits(result_t))
  ) u_results (
      .clk    (clk),
      .wr_en  (done && !pass && !direct),
      .wr_addr(queue_write),
      .wr_data(finished),
      .rd_en  (fetch),
      .rd_addr(queue_read),
      .rd_data(queued)
  );

  assign pass = done && queue_count == '0 && !held;
  assign fetch = queue_count != '0 && (!held || pop);
  assign direct = done && queue_count == '0 && held && pop;
  assign block_valid = held || pass;
  assign block_result = pass ? finished : direct_sel ? direct_q : queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      queue_write <= '0;
      queue_read <= '0;
      queue_count <= '0;
      direct_sel <= 1'b0;
    end else begin
      if (done && !pass && !direct) queue_write <= queue_write + QueueW'(1);
      if (fetch) queue_read <= queue_read + QueueW'(1);
      queue_count <= queue_count + QueueCountW'(done && !pass && !direct) - QueueCountW'(fetch);
      if (fetch) direct_sel <= 1'b0;
      else if (direct || pass) direct_sel <= 1'b1;
      held <= fetch || direct || (pass && !pop) || (held && !pop);
    end
  end

  always_ff @(posedge clk) begin
    if (direct || pass) direct_q <= finished;
  end

  // Context of every finished result, given back when the result is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_write <= '0;
      done_read  <= '0;
    end else begin
      if (done) done_write <= done_write + QueueW'(1);
      if (pop) done_read <= done_read + QueueW'(1);
    end
    if (done) ctx_queue[done_write] <= done_ctx;
  end

  assign pop_ctx = done_read == done_write ? done_ctx : ctx_queue[done_read];

  // Result port, the block path first. A result that is not taken keeps the
  // port until it is, so the payload holds.
  logic locked;
  logic locked_loop;
  logic show_loop;

  assign show_loop = locked ? locked_loop : !block_valid && loop_valid;
  assign result.valid = show_loop ? loop_valid : block_valid;
  assign result.result = show_loop ? loop_result : block_result;
  assign pop = result.valid && result.ready && !show_loop;
  assign loop_pop = result.valid && result.ready && show_loop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      locked_loop <= 1'b0;
    end else begin
      locked <= result.valid && !result.ready;
      locked_loop <= show_loop;
    end
  end

endmodule
