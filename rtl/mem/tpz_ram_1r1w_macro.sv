// One fakeregfile macro, chosen by parameter, with both ports on one clock
module tpz_ram_1r1w_macro
  import tpz_ram_macro_pkg::*;
#(
    parameter macro_e Macro = Regfile128x64,
    localparam int unsigned Depth = macro_depth(Macro),
    localparam int unsigned Width = macro_width(Macro),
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

  // Writers always send whole words
  localparam logic [Width-1:0] FullMask = '1;

  // Pin names follow the Liberty and LEF views. The Verilog file shipped with
  // these regfiles describes a single-port RAM and does not match them.
  case (Macro)
    Regfile128x64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (FullMask)
      );
    end
    Regfile64x64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (FullMask)
      );
    end
    Regfile32x46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (FullMask)
      );
    end
    default:
    begin : g_unknown
      $error("tpz_ram_1r1w_macro needs a regfile macro");
    end
  endcase

endmodule
