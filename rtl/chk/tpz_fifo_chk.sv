// Assertions for every register FIFO
module tpz_fifo_chk #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic [CountW-1:0] count
);

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !push || pop || count != CountW'(Depth));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || count != '0);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));

endmodule
