// Two-port RAM wrapper, one read and one write port, read data one cycle after the request
module tpz_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

`ifdef SYNTHESIS
  localparam bit Tiled = Depth * Width > tpz_ram_macro_pkg::FlopBitsMax;
`else
  localparam bit Tiled = 1'b0;
`endif

  // Behavioural array, also the flop array of small RAMs in synthesis. A read of
  // the address written in the same cycle returns the old word.
  if (!Tiled) begin : g_array
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end

`ifdef SYNTHESIS
  // Macro tiles
  if (Tiled) begin : g_tiled
    tpz_ram_1r1w_tiled #(
        .Depth(Depth),
        .Width(Width)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end
`endif

endmodule
