// Assertions for every register FIFO
module tpz_fifo_chk #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic [ Width-1:0] push_data,
    input logic              pop,
    input logic [ Width-1:0] head,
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

  // Reference queue, oldest entry first
  localparam int unsigned PtrW = $clog2(Depth);

  logic [Width-1:0] expected[Depth];
  logic [CountW-1:0] expected_count;
  logic [CountW-1:0] tail;

  assign tail = expected_count - CountW'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      if (pop) begin
        for (int unsigned i = 0; i + 1 < Depth; i++) expected[i] <= expected[i+1];
      end
      if (push && tail < CountW'(Depth)) expected[tail[PtrW-1:0]] <= push_data;
      expected_count <= expected_count + CountW'(push) - CountW'(pop);
    end
  end

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) count == expected_count);
  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 || head == expected[0]);

endmodule
