// Cycle models of the ASAP7 fakeram and fakeregfile macros, for simulation only

// Single-port macro. Read data comes one cycle after ce_in with we_in low and is
// unknown after any other cycle, so a wrapper that relies on the output holding
// fails here.
module tpz_fakeram_model #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    output logic [Width-1:0] rd_out,
    input  logic [AddrW-1:0] addr_in,
    input  logic             we_in,
    input  logic [Width-1:0] wd_in,
    input  logic             clk,
    input  logic             ce_in
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= 'x;
  end

endmodule

// Register file with one read and one write port and a bit write mask. A read of
// the row written on the same edge returns the old word.
module tpz_fakeregfile_model #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  tpz_fakeram_model #(
      .Depth(256),
      .Width(256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  tpz_fakeram_model #(
      .Depth(64),
      .Width(256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  tpz_fakeram_model #(
      .Depth(2048),
      .Width(39)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  tpz_fakeram_model #(
      .Depth(256),
      .Width(32)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  tpz_fakeram_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  tpz_fakeregfile_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  tpz_fakeregfile_model #(
      .Depth(64),
      .Width(64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  tpz_fakeregfile_model #(
      .Depth(32),
      .Width(46)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
