// Every RAM wrapper shape of the design side by side, plus shapes that reach the other macros
module tpz_ram_tb #(
    localparam int unsigned NumShapes = 18,
    localparam int unsigned AddrMaxW  = 16,
    localparam int unsigned DataMaxW  = 768
) (
    input  logic                               clk,
    input  logic [NumShapes-1:0]               wr_en,
    input  logic [NumShapes-1:0][AddrMaxW-1:0] wr_addr,
    input  logic [NumShapes-1:0][DataMaxW-1:0] wr_data,
    input  logic [NumShapes-1:0]               rd_en,
    input  logic [NumShapes-1:0][AddrMaxW-1:0] rd_addr,
    output logic [NumShapes-1:0][DataMaxW-1:0] rd_data,
    output logic [NumShapes-1:0]               shape_two_port,
    output logic [NumShapes-1:0][AddrMaxW-1:0] shape_depth,
    output logic [NumShapes-1:0][AddrMaxW-1:0] shape_width
);

  typedef struct packed {
    logic two_port;
    int unsigned depth;
    int unsigned width;
  } shape_t;

  // Shapes as instantiated in the design, three for the remaining macros, then two more of the design
  function automatic shape_t shape(int unsigned index);
    case (index)
      0: return '{1'b0, 192, 320};  // source slot
      1: return '{1'b0, 96, 160};  // downsampled slot
      2: return '{1'b0, 256, 160};  // luma above line
      3: return '{1'b0, 128, 160};  // chroma above line
      4: return '{1'b0, 384, 160};  // final store samples
      5: return '{1'b0, 384, 256};  // final store levels
      6: return '{1'b0, 512, 60};  // decision list
      7: return '{1'b1, 128, 320};  // rough-search above line
      8: return '{1'b1, 682, 20};  // candidate store
      9: return '{1'b1, 384, 40};  // original sample cache bank
      10: return '{1'b1, 16, 256};  // level delay, kept in flops
      11: return '{1'b1, 64, 320};  // prediction delay
      12: return '{1'b1, 32, 705};  // lane results
      13: return '{1'b0, 4096, 10};
      14: return '{1'b0, 256, 512};
      15: return '{1'b0, 64, 512};
      16: return '{1'b1, 128, 40};  // edge map bank
      default: return '{1'b1, 96, 256};  // scratch levels
    endcase
  endfunction

  for (genvar s = 0; s < NumShapes; s++) begin : g_shape
    localparam shape_t Shape = shape(s);
    localparam int unsigned AddrW = $clog2(Shape.depth);
    localparam int unsigned DataW = Shape.width;

    logic [DataW-1:0] data;

    assign shape_two_port[s] = Shape.two_port;
    assign shape_depth[s] = AddrMaxW'(Shape.depth);
    assign shape_width[s] = AddrMaxW'(Shape.width);
    assign rd_data[s] = DataMaxW'(data);

    if (Shape.two_port) begin : g_1r1w
      tpz_ram_1r1w #(
          .Depth(Shape.depth),
          .Width(DataW)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[s]),
          .wr_addr(wr_addr[s][AddrW-1:0]),
          .wr_data(wr_data[s][DataW-1:0]),
          .rd_en  (rd_en[s]),
          .rd_addr(rd_addr[s][AddrW-1:0]),
          .rd_data(data)
      );
    end else begin : g_1rw
      tpz_ram_1rw #(
          .Depth(Shape.depth),
          .Width(DataW)
      ) u_ram (
          .clk  (clk),
          .en   (wr_en[s] || rd_en[s]),
          .we   (wr_en[s]),
          .addr (wr_en[s] ? wr_addr[s][AddrW-1:0] : rd_addr[s][AddrW-1:0]),
          .wdata(wr_data[s][DataW-1:0]),
          .rdata(data)
      );
    end

`ifdef SYNTHESIS
    // Mapping report
    localparam bit Flops = Shape.depth * Shape.width <= tpz_ram_macro_pkg::FlopBitsMax;
    localparam tpz_ram_macro_pkg::macro_e Macro = tpz_ram_macro_pkg::pick_macro(
        Shape.two_port, Shape.depth, Shape.width
    );
    localparam int unsigned Rows = tpz_ram_macro_pkg::tile_rows(Macro, Shape.depth);
    localparam int unsigned Columns = tpz_ram_macro_pkg::tile_columns(Macro, Shape.width);

    initial begin
      if (Flops) $display("map shape %0d: flops", s);
      else $display("map shape %0d: %s, %0d x %0d tiles", s, Macro.name(), Rows, Columns);
    end
`endif
  end

endmodule
