// One single-port fakeram macro, chosen by parameter
module tpz_ram_1rw_macro
  import tpz_ram_macro_pkg::*;
#(
    parameter macro_e Macro = Fakeram256x32,
    localparam int unsigned Depth = macro_depth(Macro),
    localparam int unsigned Width = macro_width(Macro),
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  case (Macro)
    Fakeram256x256: begin : g_256x256
      fakeram7_256x256 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (ce)
      );
    end
    Fakeram64x256: begin : g_64x256
      fakeram7_64x256 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (ce)
      );
    end
    Fakeram2048x39: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (ce)
      );
    end
    Fakeram256x32: begin : g_256x32
      fakeram7_256x32 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (ce)
      );
    end
    Fakeram128x64: begin : g_128x64
      fakeram7_128x64 u_macro (
          .rd_out (rdata),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata),
          .clk    (clk),
          .ce_in  (ce)
      );
    end
    default:
    begin : g_unknown
      $error("tpz_ram_1rw_macro needs a single-port macro");
    end
  endcase

endmodule
