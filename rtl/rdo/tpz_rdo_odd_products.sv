// Products of one sample with every magnitude of the odd half of an N-point DCT
// matrix, product i for angle (32 / N) * (2i + 1). Every product is one add or
// subtract on top of the shared multiples 3x, 5x, 9x and 11x, because Yosys
// maps a constant multiply as one adder per set bit and shares nothing.
module tpz_rdo_odd_products
  import tpz_rdo_pkg::*;
#(
    parameter  int unsigned Points = 32,
    parameter  int unsigned InW    = 17,
    localparam int unsigned OutW   = InW + 7
) (
    input  logic signed [     InW-1:0]           value,
    output logic        [Points/2-1:0][OutW-1:0] product
);

  typedef logic signed [OutW-1:0] wide_t;

  // Each size uses only some of the multiples
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t x1;
  wide_t x3;
  wide_t x5;
  wide_t x9;
  wide_t x11;
  /* verilator lint_on UNUSEDSIGNAL */

  // Shared multiples
  assign x1  = wide_t'(value);
  assign x3  = x1 + (x1 <<< 1);
  assign x5  = x1 + (x1 <<< 2);
  assign x9  = x1 + (x1 <<< 3);
  assign x11 = (x1 <<< 3) + x3;

  for (genvar i = 0; i < Points / 2; i++) begin : g_product
    localparam int Magnitude = dct_magnitude((32 / Points) * (2 * i + 1));
    case (Magnitude)
      4: begin : g_4
        assign product[i] = x1 <<< 2;
      end
      9: begin : g_9
        assign product[i] = x9;
      end
      13: begin : g_13
        assign product[i] = (x1 <<< 3) + x5;
      end
      18: begin : g_18
        assign product[i] = x9 <<< 1;
      end
      22: begin : g_22
        assign product[i] = x11 <<< 1;
      end
      25: begin : g_25
        assign product[i] = (x5 <<< 2) + x5;
      end
      31: begin : g_31
        assign product[i] = (x1 <<< 5) - x1;
      end
      36: begin : g_36
        assign product[i] = x9 <<< 2;
      end
      38: begin : g_38
        assign product[i] = (x1 <<< 5) + (x3 <<< 1);
      end
      43: begin : g_43
        assign product[i] = (x5 <<< 3) + x3;
      end
      46: begin : g_46
        assign product[i] = (x3 <<< 4) - (x1 <<< 1);
      end
      50: begin : g_50
        assign product[i] = (x5 <<< 3) + (x5 <<< 1);
      end
      54: begin : g_54
        assign product[i] = (x3 <<< 4) + (x3 <<< 1);
      end
      57: begin : g_57
        assign product[i] = (x3 <<< 4) + x9;
      end
      61: begin : g_61
        assign product[i] = (x1 <<< 6) - x3;
      end
      67: begin : g_67
        assign product[i] = (x1 <<< 6) + x3;
      end
      70: begin : g_70
        assign product[i] = (x1 <<< 6) + (x3 <<< 1);
      end
      73: begin : g_73
        assign product[i] = (x1 <<< 6) + x9;
      end
      75: begin : g_75
        assign product[i] = (x5 <<< 4) - x5;
      end
      78: begin : g_78
        assign product[i] = (x5 <<< 4) - (x1 <<< 1);
      end
      80: begin : g_80
        assign product[i] = x5 <<< 4;
      end
      82: begin : g_82
        assign product[i] = (x1 <<< 6) + (x9 <<< 1);
      end
      83: begin : g_83
        assign product[i] = (x5 <<< 4) + x3;
      end
      85: begin : g_85
        assign product[i] = (x5 <<< 4) + x5;
      end
      87: begin : g_87
        assign product[i] = (x3 <<< 5) - x9;
      end
      88: begin : g_88
        assign product[i] = x11 <<< 3;
      end
      89: begin : g_89
        assign product[i] = (x5 <<< 4) + x9;
      end
      90: begin : g_90
        assign product[i] = (x5 <<< 4) + (x5 <<< 1);
      end
      default:
      begin : g_unknown
        $error("no shift-and-add form for magnitude %0d", Magnitude);
      end
    endcase
  end

endmodule
