// Fixed delay line in a two-port RAM, written every cycle
module tpz_rdo_delay #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Delay = 8,
    localparam int unsigned Depth = 1 << $clog2(Delay + 1),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] data_in,
    output logic [Width-1:0] data_out
);

  logic [AddrW-1:0] write_addr;
  logic [AddrW-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) write_addr <= '0;
    else write_addr <= write_addr + AddrW'(1);
  end

  assign read_addr = write_addr - AddrW'(Delay - 1);

  tpz_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(write_addr),
      .wr_data(data_in),
      .rd_en  (1'b1),
      .rd_addr(read_addr),
      .rd_data(data_out)
  );

endmodule
