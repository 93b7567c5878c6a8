// Candidate list of one PU, kept sorted by cost and then by mode
module tpz_rmd_sort
  import tpz_pkg::*;
#(
    parameter  int unsigned JrmdW  = 26,
    localparam int unsigned CountW = $clog2(MaxRmdCands + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              clear,
    input logic              insert,
    input logic  [JrmdW-1:0] insert_cost,
    input mode_t             insert_mode,

    output logic  [     CountW-1:0] count,
    output mode_t [MaxRmdCands-1:0] modes
);

  logic [MaxRmdCands-1:0] valid;
  logic [MaxRmdCands-1:0][JrmdW-1:0] costs;
  logic [MaxRmdCands-1:0] goes_after;

  // Entries that stay ahead of the new one
  always_comb begin
    for (int i = 0; i < MaxRmdCands; i++) begin
      goes_after[i] = valid[i] && (costs[i] < insert_cost
                                   || (costs[i] == insert_cost && modes[i] < insert_mode));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else if (clear) valid <= '0;
    else if (insert) valid <= {valid[MaxRmdCands-2:0], 1'b1};
  end

  always_ff @(posedge clk) begin
    if (insert && !clear) begin
      if (!goes_after[0]) begin
        costs[0] <= insert_cost;
        modes[0] <= insert_mode;
      end
      for (int i = 1; i < MaxRmdCands; i++) begin
        if (goes_after[i-1] && !goes_after[i]) begin
          costs[i] <= insert_cost;
          modes[i] <= insert_mode;
        end else if (!goes_after[i-1]) begin
          costs[i] <= costs[i-1];
          modes[i] <= modes[i-1];
        end
      end
    end
  end

  always_comb begin
    count = '0;
    for (int i = 0; i < MaxRmdCands; i++) count = count + CountW'(valid[i]);
  end

endmodule
