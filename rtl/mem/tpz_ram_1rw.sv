// Single-port RAM wrapper, read data one cycle after the request
module tpz_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  // Behavioural array; synthesis maps arrays over 4,096 bits to fakeram macros
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

endmodule
