// Two-port RAM built from a grid of fakeregfile macros for synthesis. Each
// address splits into a row inside a macro and a depth tile, and the read tile
// is registered to pick the data one cycle later. The last read word is held
// because the macros give no data after a cycle without a read.
module tpz_ram_1r1w_tiled
  import tpz_ram_macro_pkg::*;
#(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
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

  localparam macro_e Macro = pick_macro(1'b1, Depth, Width);
  localparam int unsigned RowW = $clog2(macro_depth(Macro));
  localparam int unsigned MacroW = macro_width(Macro);
  localparam int unsigned DepthTiles = tile_rows(Macro, Depth);
  localparam int unsigned WidthTiles = tile_columns(Macro, Width);
  localparam int unsigned TileW = AddrW > RowW ? AddrW - RowW : 1;
  localparam int unsigned PaddedW = WidthTiles * MacroW;

  logic [RowW-1:0] wr_row;
  logic [TileW-1:0] wr_tile;
  logic [RowW-1:0] rd_row;
  logic [TileW-1:0] rd_tile;
  logic [PaddedW-1:0] padded_data;
  // Spare read bits of the last column stay open
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DepthTiles-1:0][PaddedW-1:0] tile_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_q;
  logic [TileW-1:0] read_tile_q;
  logic [Width-1:0] selected;
  logic [Width-1:0] held;

  // Address split
  if (AddrW > RowW) begin : g_split
    assign wr_row  = wr_addr[RowW-1:0];
    assign wr_tile = wr_addr[AddrW-1:RowW];
    assign rd_row  = rd_addr[RowW-1:0];
    assign rd_tile = rd_addr[AddrW-1:RowW];
  end else begin : g_one_tile
    assign wr_row  = RowW'(wr_addr);
    assign wr_tile = '0;
    assign rd_row  = RowW'(rd_addr);
    assign rd_tile = '0;
  end

  // Spare bits of the last column are written as zero
  assign padded_data = PaddedW'(wr_data);

  // Macro grid. A read of the row being written in the same cycle is taken
  // to return the old word, as in the behavioural wrapper. The Liberty view
  // does not say what the regfile returns then.
  for (genvar d = 0; d < DepthTiles; d++) begin : g_row
    for (genvar c = 0; c < WidthTiles; c++) begin : g_column
      tpz_ram_1r1w_macro #(
          .Macro(Macro)
      ) u_macro (
          .clk    (clk),
          .wr_en  (wr_en && wr_tile == TileW'(d)),
          .wr_addr(wr_row),
          .wr_data(padded_data[c*MacroW+:MacroW]),
          .rd_en  (rd_en && rd_tile == TileW'(d)),
          .rd_addr(rd_row),
          .rd_data(tile_rdata[d][c*MacroW+:MacroW])
      );
    end
  end

  // Read steering
  always_ff @(posedge clk) begin
    read_q <= rd_en;
    if (rd_en) read_tile_q <= rd_tile;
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

  assign rd_data = read_q ? selected : held;

endmodule
