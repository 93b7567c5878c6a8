// Best three candidates of one PU, with up to two inserts per cycle
//
// Only the head of the sorted list leaves the rough search (at most three
// kept candidates, two rough modes), so we keep the three lowest costs, ties
// to the lower mode, and count every insert for the list length.
module tpz_rmd_sort
  import tpz_pkg::*;
#(
    parameter  int unsigned JrmdW  = 28,
    localparam int unsigned CountW = $clog2(MaxRmdCands + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                   clear,
    input logic  [1:0]            insert,
    input logic  [1:0][JrmdW-1:0] insert_cost,
    input mode_t [1:0]            insert_mode,

    output logic  [     CountW-1:0] count,
    output mode_t [MaxRdoCands-1:0] modes,
    output logic  [      JrmdW-1:0] lead_cost
);

  localparam int unsigned Items = MaxRdoCands + 2;

  logic [MaxRdoCands-1:0] valid;
  logic [MaxRdoCands-1:0][JrmdW-1:0] costs;

  // Old entries and the new ones side by side, each ranked by the others ahead of it
  logic [Items-1:0] item_valid;
  logic [Items-1:0][JrmdW-1:0] item_cost;
  mode_t [Items-1:0] item_mode;
  logic [Items-1:0][2:0] rank;

  always_comb begin
    for (int i = 0; i < MaxRdoCands; i++) begin
      item_valid[i] = valid[i];
      item_cost[i]  = costs[i];
      item_mode[i]  = modes[i];
    end
    for (int n = 0; n < 2; n++) begin
      item_valid[MaxRdoCands+n] = insert[n];
      item_cost[MaxRdoCands+n]  = insert_cost[n];
      item_mode[MaxRdoCands+n]  = insert_mode[n];
    end
    for (int i = 0; i < Items; i++) begin
      rank[i] = '0;
      for (int j = 0; j < Items; j++) begin
        if (j != i && item_valid[j] && (item_cost[j] < item_cost[i]
            || (item_cost[j] == item_cost[i] && item_mode[j] < item_mode[i]))) begin
          rank[i] = rank[i] + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      count <= '0;
    end else if (clear) begin
      valid <= '0;
      count <= '0;
    end else if (insert != '0) begin
      for (int slot = 0; slot < MaxRdoCands; slot++) begin
        logic hit;
        hit = 1'b0;
        for (int i = 0; i < Items; i++) begin
          if (item_valid[i] && rank[i] == 3'(slot)) hit = 1'b1;
        end
        valid[slot] <= hit;
      end
      count <= count + CountW'(insert[0]) + CountW'(insert[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (insert != '0 && !clear) begin
      for (int slot = 0; slot < MaxRdoCands; slot++) begin
        for (int i = 0; i < Items; i++) begin
          if (item_valid[i] && rank[i] == 3'(slot)) begin
            costs[slot] <= item_cost[i];
            modes[slot] <= item_mode[i];
          end
        end
      end
    end
  end

  assign lead_cost = costs[0];

endmodule
