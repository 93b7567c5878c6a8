// Rate-distortion comparison of up to five entries in order.
// Entries go in one a cycle once they are ready, their J comes out of
// tpz_tree_rdcost three cycles later and is compared in the fourth. An entry wins only with a strictly lower
// J, so the earlier entry wins a tie.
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
    input  logic                entry_ready,
    input  logic [   DistW-1:0] entry_dist,
    input  logic [CostSumW-1:0] entry_rate,
    output logic [         2:0] best_index,
    output logic                done
);

  logic busy;
  logic feed_valid;
  logic [2:0] in_flight;
  logic [2:0] result_index;
  logic j_valid;
  logic [JW-1:0] j;
  logic [JW-1:0] best_j;
  logic best_valid;

  assign feed_valid = busy && feed != count && entry_ready;

  tpz_tree_rdcost u_cost (
      .clk      (clk),
      .rst_n    (rst_n),
      .lambda   (lambda),
      .in_valid (feed_valid),
      .in_dist  (entry_dist),
      .in_rate  (entry_rate),
      .out_valid(j_valid),
      .out_j    (j)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      feed       <= '0;
      in_flight  <= '0;
      best_valid <= 1'b0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      in_flight <= in_flight + 3'(feed_valid) - 3'(j_valid);
      if (start) begin
        busy         <= 1'b1;
        feed         <= '0;
        result_index <= '0;
        best_valid   <= 1'b0;
      end else if (feed_valid) begin
        feed <= feed + 3'd1;
      end

      // Compare
      if (j_valid) begin
        if (!best_valid || j < best_j) begin
          best_j     <= j;
          best_index <= result_index;
        end
        best_valid   <= 1'b1;
        result_index <= result_index + 3'd1;
      end

      if (busy && feed == count && !start &&
          (in_flight == '0 || in_flight == 3'd1 && j_valid)) begin
        busy <= 1'b0;
        done <= 1'b1;
      end
    end
  end

endmodule
