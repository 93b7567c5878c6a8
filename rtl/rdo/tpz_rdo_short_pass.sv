// One pass of the 4x4 DCT or DST on four lines of four, without registers. Every
// output is one sum of shifted inputs and butterflies, with the DST and the DCT
// terms sharing the rows of that sum through a multiplexer, so each output has
// one carry-save tree and one carry-propagate adder whichever transform runs.
// Line l is elements 4l .. 4l+3 of the input, and output element 4l+j is
// coefficient j of line l (forward) or sample j of line l (inverse).
module tpz_rdo_short_pass
  import tpz_rdo_pkg::*;
#(
    parameter  bit          Inverse = 1'b0,
    parameter  int unsigned InW     = 16,
    parameter  int unsigned SumW    = 25,
    parameter  int unsigned Shift8  = 7,
    parameter  int unsigned Shift10 = 7,
    parameter  bit          Clip    = 1'b0,
    localparam int unsigned Terms   = 7
) (
    input  logic  [BeatElems-1:0][InW-1:0] line_in,
    input  logic                           dst,
    input  logic                           bit_depth_10,
    output coef_t [BeatElems-1:0]          line_out
);

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [InW+1:0] pair_t;

  // A subtracted term is added inverted, and its missing one goes into the
  // constant of its sum. These are the inverted terms of each output below.
  function automatic int inverted_terms(input bit use_dst, input logic [1:0] j);
    int dct_count[4];
    int dst_count[4];
    if (Inverse) begin
      dct_count = '{0, 4, 2, 6};
      dst_count = '{3, 4, 0, 4};
    end else begin
      dct_count = '{0, 0, 1, 4};
      dst_count = '{3, 0, 4, 4};
    end
    return use_dst ? dst_count[j] : dct_count[j];
  endfunction

  function automatic sum_t widen(input pair_t value);
    return sum_t'(value);
  endfunction

  function automatic sum_t up(input sum_t value, input int places);
    return value <<< places;
  endfunction

  function automatic sum_t down(input sum_t value, input int places);
    return ~(value <<< places);
  endfunction

  function automatic coef_t clip16(input sum_t value);
    if (value > sum_t'(32767)) return 16'sh7fff;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return coef_t'(value);
  endfunction

  logic [3:0] shift;
  sum_t rounding;

  assign shift = bit_depth_10 ? 4'(Shift10) : 4'(Shift8);
  assign rounding = sum_t'(1) <<< (shift - 4'd1);

  for (genvar l = 0; l < 4; l++) begin : g_line
    pair_t narrow[4];
    sum_t x[4];
    sum_t e0;
    sum_t e1;
    sum_t c1;
    sum_t c2;
    sum_t c3;
    sum_t [3:0][Terms-1:0] dst_term;
    sum_t [3:0][Terms-1:0] dct_term;

    for (genvar i = 0; i < 4; i++) begin : g_in
      assign narrow[i] = pair_t'(signed'(line_in[4*l+i]));
      assign x[i] = widen(narrow[i]);
    end

    // Butterflies and 74 times the odd input of the DST
    if (Inverse) begin : g_inverse
      sum_t t;

      assign e0 = widen(narrow[0] + narrow[2]);
      assign e1 = widen(narrow[0] - narrow[2]);
      assign c1 = widen(narrow[2] + narrow[3]);
      assign c2 = widen(narrow[0] - narrow[3]);
      assign t = widen(narrow[0] - narrow[2] + narrow[3]);
      assign c3 = up(x[1], 6) + up(x[1], 3) + up(x[1], 1);

      // 64a + 83x1 + 36x3 and 29a + 55c1 + 74x1
      assign dct_term[0] = '{
              up(e0, 6),
              up(x[1], 6),
              up(x[1], 4),
              up(x[1], 1),
              up(x[1], 0),
              up(x[3], 5),
              up(x[3], 2)
          };
      assign dst_term[0] = '{
              up(e0, 5),
              down(e0, 2),
              up(e0, 0),
              up(c1, 6),
              down(c1, 3),
              down(c1, 0),
              c3
          };

      // 64b + 36x1 - 83x3 and 55c2 - 29c1 + 74x1
      assign dct_term[1] = '{
              up(e1, 6),
              up(x[1], 5),
              up(x[1], 2),
              down(x[3], 6),
              down(x[3], 4),
              down(x[3], 1),
              down(x[3], 0)
          };
      assign dst_term[1] = '{
              up(c2, 6),
              down(c2, 3),
              down(c2, 0),
              down(c1, 5),
              up(c1, 2),
              down(c1, 0),
              c3
          };

      // 64b - 36x1 + 83x3 and 74t
      assign dct_term[2] = '{
              up(e1, 6),
              down(x[1], 5),
              down(x[1], 2),
              up(x[3], 6),
              up(x[3], 4),
              up(x[3], 1),
              up(x[3], 0)
          };
      assign dst_term[2] = '{up(t, 6), up(t, 3), up(t, 1), '0, '0, '0, '0};

      // 64a - 83x1 - 36x3 and 55a + 29c2 - 74x1
      assign dct_term[3] = '{
              up(e0, 6),
              down(x[1], 6),
              down(x[1], 4),
              down(x[1], 1),
              down(x[1], 0),
              down(x[3], 5),
              down(x[3], 2)
          };
      assign dst_term[3] = '{
              up(e0, 6),
              down(e0, 3),
              down(e0, 0),
              up(c2, 5),
              down(c2, 2),
              up(c2, 0),
              down(c3, 0)
          };
    end else begin : g_forward
      sum_t o0;
      sum_t o1;
      sum_t s;

      assign e0 = widen(narrow[0] + narrow[3]);
      assign e1 = widen(narrow[1] + narrow[2]);
      assign o0 = widen(narrow[0] - narrow[3]);
      assign o1 = widen(narrow[1] - narrow[2]);
      assign c1 = widen(narrow[1] + narrow[3]);
      assign c2 = widen(narrow[0] - narrow[1]);
      assign s = widen(narrow[0] + narrow[1] - narrow[3]);
      assign c3 = up(x[2], 6) + up(x[2], 3) + up(x[2], 1);

      // 64e0 + 64e1 and 29e0 + 55c1 + 74x2
      assign dct_term[0] = '{up(e0, 6), up(e1, 6), '0, '0, '0, '0, '0};
      assign dst_term[0] = '{
              up(e0, 5),
              down(e0, 2),
              up(e0, 0),
              up(c1, 6),
              down(c1, 3),
              down(c1, 0),
              c3
          };

      // 83o0 + 36o1 and 74s
      assign dct_term[1] = '{up(o0, 6), up(o0, 4), up(o0, 1), up(o0, 0), up(o1, 5), up(o1, 2), '0};
      assign dst_term[1] = '{up(s, 6), up(s, 3), up(s, 1), '0, '0, '0, '0};

      // 64e0 - 64e1 and 29c2 + 55e0 - 74x2
      assign dct_term[2] = '{up(e0, 6), down(e1, 6), '0, '0, '0, '0, '0};
      assign dst_term[2] = '{
              up(c2, 5),
              down(c2, 2),
              up(c2, 0),
              up(e0, 6),
              down(e0, 3),
              down(e0, 0),
              down(c3, 0)
          };

      // 36o0 - 83o1 and 55c2 - 29c1 + 74x2
      assign dct_term[3] = '{
              up(o0, 5),
              up(o0, 2),
              down(o1, 6),
              down(o1, 4),
              down(o1, 1),
              down(o1, 0),
              '0
          };
      assign dst_term[3] = '{
              up(c2, 6),
              down(c2, 3),
              down(c2, 0),
              down(c1, 5),
              up(c1, 2),
              down(c1, 0),
              c3
          };
    end

    // One sum per output, rounded, shifted and cut or clipped to 16 bits
    for (genvar j = 0; j < 4; j++) begin : g_out
      localparam int DctOnes = inverted_terms(1'b0, 2'(j));
      localparam int DstOnes = inverted_terms(1'b1, 2'(j));

      sum_t sum;

      always_comb begin
        sum = rounding + sum_t'(dst ? DstOnes : DctOnes);
        for (int k = 0; k < Terms; k++) sum += dst ? dst_term[j][k] : dct_term[j][k];
      end

      if (Clip) begin : g_clip
        assign line_out[4*l+j] = clip16(sum >>> shift);
      end else begin : g_cut
        assign line_out[4*l+j] = coef_t'(sum >>> shift);
      end
    end
  end

endmodule
