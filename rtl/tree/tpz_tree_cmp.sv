// Rate-distortion comparison of up to five entries in order.
// Entries go in one a cycle and their J is formed a cycle later. An entry wins
// only with a strictly lower J, so the earlier entry wins a tie.
module tpz_tree_cmp
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0] lambda,

    input  logic                start,
    input  logic [         2:0] count,
    output logic [         2:0] feed,
    input  logic [   DistW-1:0] entry_dist,
    input  logic [CostSumW-1:0] entry_rate,
    output logic [         2:0] best_index,
    output logic                done
);

  logic busy;
  logic pipe_valid;
  logic [2:0] pipe_index;
  logic [DistW-1:0] pipe_dist;
  logic [LambdaRdoW+CostSumW+3:0] pipe_product;
  logic [JW-1:0] best_j;
  logic best_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      feed       <= '0;
      pipe_valid <= 1'b0;
      best_valid <= 1'b0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy       <= 1'b1;
        feed       <= '0;
        best_valid <= 1'b0;
      end else if (busy && feed != count) begin
        feed <= feed + 3'd1;
      end
      pipe_valid <= busy && feed != count;
      if (pipe_valid) begin
        logic [JW-1:0] j;
        j = JW'(pipe_dist) + JW'(pipe_product >> 12);
        if (!best_valid || j < best_j) begin
          best_j     <= j;
          best_index <= pipe_index;
        end
        best_valid <= 1'b1;
      end
      if (busy && feed == count && !pipe_valid && !start) begin
        busy <= 1'b0;
        done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_index <= feed;
    pipe_dist <= entry_dist;
    pipe_product <= (LambdaRdoW + CostSumW + 4)'(lambda) * (LambdaRdoW + CostSumW + 4)'(entry_rate);
  end

endmodule
