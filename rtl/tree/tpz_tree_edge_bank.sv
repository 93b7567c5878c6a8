// One bank of the edge maps, a two-port RAM that also returns a word written in the read cycle
module tpz_tree_edge_bank #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 40,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  logic [Width-1:0] ram_data;
  logic bypass;
  logic [Width-1:0] bypass_data;

  tpz_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_data)
  );

  // The RAM returns the old word when a read meets a write of the same
  // address, so we keep the new word and return it instead. Like the RAM
  // output, the choice holds until the next read.
  always_ff @(posedge clk) begin
    if (!rst_n) bypass <= 1'b0;
    else if (rd_en) bypass <= wr_en && wr_addr == rd_addr;
  end

  always_ff @(posedge clk) begin
    if (rd_en) bypass_data <= wr_data;
  end

  assign rd_data = bypass ? bypass_data : ram_data;

endmodule
