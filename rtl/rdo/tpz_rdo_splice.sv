// References of a 4x4 luma job after splicing from the loop stores and
// substitution of the units marked unavailable. The left and below-left units
// come from a source block's right column, the above and above-right units from
// its bottom row and the corner from its bottom-right sample.
module tpz_rdo_splice
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
#(
    parameter bit LaneIndex = 1'b0
) (
    input  sample_t    [ LoopRefs-1:0] refs_in,
    input  logic       [LoopUnits-1:0] avail,
    input  splice_t    [LoopUnits-1:0] splice,
    input  logic                       bit_depth_10,
    input  loop_link_t                 own_link,
    input  loop_link_t                 other_link,
    output logic                       sources_ready,
    output sample_t    [ LoopRefs-1:0] refs_out
);

  // Unit of reference k, and the first and last reference of unit u
  function automatic int unit_of(input int k);
    if (k < 4) return 0;
    if (k < 8) return 1;
    if (k == 8) return 2;
    if (k < 13) return 3;
    return 4;
  endfunction

  function automatic int unit_first(input int u);
    case (u)
      0: return 0;
      1: return 4;
      2: return 8;
      3: return 9;
      default: return 13;
    endcase
  endfunction

  function automatic int unit_last(input int u);
    case (u)
      0: return 3;
      1: return 7;
      2: return 8;
      3: return 12;
      default: return 16;
    endcase
  endfunction

  // Splicing
  sample_t [LoopRefs-1:0] spliced;

  always_comb begin
    sources_ready = 1'b1;
    spliced = refs_in;
    for (int u = 0; u < LoopUnits; u++) begin
      logic own;
      sample_t [3:0] column;
      sample_t [3:0] row;
      own = splice[u].lane == LaneIndex;
      column = own ? own_link.right[splice[u].slot] : other_link.right[splice[u].slot];
      row = own ? own_link.bottom[splice[u].slot] : other_link.bottom[splice[u].slot];
      if (splice[u].take) begin
        sources_ready = sources_ready && (own ? own_link.ready[splice[u].slot]
                                              : other_link.ready[splice[u].slot]);
        case (u)
          0: for (int k = 0; k < 4; k++) spliced[k] = column[3-k];
          1: for (int k = 0; k < 4; k++) spliced[4+k] = column[3-k];
          2: spliced[8] = row[3];
          3: for (int k = 0; k < 4; k++) spliced[9+k] = row[k];
          default: for (int k = 0; k < 4; k++) spliced[13+k] = row[k];
        endcase
      end
    end
  end

  // Substitution. Whole units are available or not, so an unavailable unit
  // copies the last sample of the nearest available unit before it, or, with
  // none before it, the first sample of the first available unit.
  sample_t [LoopUnits-1:0] fill;

  always_comb begin
    sample_t middle;
    sample_t first_value;
    middle = bit_depth_10 ? sample_t'(512) : sample_t'(128);
    first_value = middle;
    for (int u = LoopUnits - 1; u >= 0; u--) begin
      if (avail[u]) first_value = spliced[unit_first(u)];
    end
    for (int u = 0; u < LoopUnits; u++) begin
      fill[u] = first_value;
      for (int v = 0; v < u; v++) begin
        if (avail[v]) fill[u] = spliced[unit_last(v)];
      end
    end
    for (int k = 0; k < LoopRefs; k++) begin
      refs_out[k] = avail[unit_of(k)] ? spliced[k] : fill[unit_of(k)];
    end
  end

endmodule
