// Single-port RAM wrapper, read data one cycle after the request
module tpz_ram_1rw #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef SYNTHESIS
  localparam bit Tiled = Depth * Width > tpz_ram_macro_pkg::FlopBitsMax;
`else
  localparam bit Tiled = 1'b0;
`endif

  // Behavioural array, also the flop array of small RAMs in synthesis
  if (!Tiled) begin : g_array
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

`ifdef SYNTHESIS
  // Macro tiles
  if (Tiled) begin : g_tiled
    tpz_ram_1rw_tiled #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end
`endif

endmodule
