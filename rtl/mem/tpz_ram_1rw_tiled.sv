// Single-port RAM built from a grid of fakeram macros for synthesis. The low
// address bits give the row inside a macro and the high bits give the depth
// tile, which is registered to pick the read data one cycle later. The macros
// drive nothing useful after a cycle without a read, so we hold the last read
// word here to match the behavioural wrapper.
module tpz_ram_1rw_tiled
  import tpz_ram_macro_pkg::*;
#(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam macro_e Macro = pick_macro(1'b0, Depth, Width);
  localparam int unsigned RowW = $clog2(macro_depth(Macro));
  localparam int unsigned MacroW = macro_width(Macro);
  localparam int unsigned DepthTiles = tile_rows(Macro, Depth);
  localparam int unsigned WidthTiles = tile_columns(Macro, Width);
  localparam int unsigned TileW = AddrW > RowW ? AddrW - RowW : 1;
  localparam int unsigned PaddedW = WidthTiles * MacroW;

  logic [RowW-1:0] row;
  logic [TileW-1:0] tile;
  logic [PaddedW-1:0] padded_wdata;
  // Spare read bits of the last column stay open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DepthTiles-1:0][PaddedW-1:0] tile_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read;
  logic read_q;
  logic [TileW-1:0] read_tile_q;
  logic [Width-1:0] selected;
  logic [Width-1:0] held;

  // Address split
  if (AddrW > RowW) begin : g_split
    assign row  = addr[RowW-1:0];
    assign tile = addr[AddrW-1:RowW];
  end else begin : g_one_tile
    assign row  = RowW'(addr);
    assign tile = '0;
  end

  // Spare bits of the last column are written as zero
  assign padded_wdata = PaddedW'(wdata);

  // Macro grid
  for (genvar d = 0; d < DepthTiles; d++) begin : g_row
    for (genvar c = 0; c < WidthTiles; c++) begin : g_column
      tpz_ram_1rw_macro #(
          .Macro(Macro)
      ) u_macro (
          .clk  (clk),
          .ce   (en && tile == TileW'(d)),
          .we   (we),
          .addr (row),
          .wdata(padded_wdata[c*MacroW+:MacroW]),
          .rdata(tile_rdata[d][c*MacroW+:MacroW])
      );
    end
  end

  // Read steering
  assign read = en && !we;

  always_ff @(posedge clk) begin
    read_q <= read;
    if (read) read_tile_q <= tile;
  end

  always_comb begin
    selected = tile_rdata[0][Width-1:0];
    for (int d = 1; d < DepthTiles; d++) begin
      if (read_tile_q == TileW'(d)) selected = tile_rdata[d][Width-1:0];
    end
  end

  // Read hold
  always_ff @(posedge clk) begin
    if (read_q) held <= selected;
  end

  assign rdata = read_q ? selected : held;

endmodule
