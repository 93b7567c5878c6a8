// Small register FIFO
module tpz_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 8,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    input  logic             pop,
    output logic [Width-1:0] head,
    output logic             empty,
    output logic             full
);

  // Pointers wrap on their own, so the depth must be a power of two
  if ((1 << PtrW) != Depth) begin : g_depth_check
    $error("tpz_fifo depth must be a power of two");
  end

  logic [Width-1:0] entries[Depth];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] count;

  assign head  = entries[read_ptr];
  assign empty = count == '0;
  assign full  = count == CountW'(Depth);

  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= push_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

endmodule
