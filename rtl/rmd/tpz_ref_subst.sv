// Reference sample substitution of one block, 4x4 to 32x32
//
// Every unavailable reference takes the nearest available one before it in
// scan order, or the first available one when none precedes it, and all take
// the mid-grey value when none is available. The "nearest before" search is a
// Kogge-Stone prefix scan and the "first available" search a reduction tree,
// so the depth is eight mux levels for 129 entries.
module tpz_ref_subst
  import tpz_pkg::*;
(
    input  logic [MaxRefs-1:0][SampleW-1:0] refs_in,
    input  logic [MaxRefs-1:0]              avail_in,
    input  logic [        2:0]              log2_size,
    input  logic                            bit_depth_10,
    output logic [MaxRefs-1:0][SampleW-1:0] refs_out
);

  localparam int unsigned ScanLevels = $clog2(MaxRefs);
  localparam int unsigned TreeLeaves = 1 << ScanLevels;
  localparam int unsigned IndexW = $clog2(MaxRefs);

  // Entries in use
  logic [ IndexW-1:0] last_index;
  logic [MaxRefs-1:0] in_use;
  logic [MaxRefs-1:0] avail;

  always_comb begin
    last_index = IndexW'(4 << log2_size);
    for (int i = 0; i < MaxRefs; i++) begin
      in_use[i] = IndexW'(i) <= last_index;
    end
    avail = avail_in & in_use;
  end

  // Nearest available at or before each entry
  logic [MaxRefs-1:0] scan_valid[ScanLevels+1];
  sample_t [MaxRefs-1:0] scan_value[ScanLevels+1];

  always_comb begin
    scan_valid[0] = avail;
    scan_value[0] = refs_in;
    for (int level = 0; level < ScanLevels; level++) begin
      for (int i = 0; i < MaxRefs; i++) begin
        if (i >= (1 << level) && !scan_valid[level][i]) begin
          scan_valid[level+1][i] = scan_valid[level][i-(1<<level)];
          scan_value[level+1][i] = scan_value[level][i-(1<<level)];
        end else begin
          scan_valid[level+1][i] = scan_valid[level][i];
          scan_value[level+1][i] = scan_value[level][i];
        end
      end
    end
  end

  // First available entry
  logic [TreeLeaves-1:0] first_valid[ScanLevels+1];
  sample_t [TreeLeaves-1:0] first_value[ScanLevels+1];

  always_comb begin
    first_valid[0] = '0;
    first_value[0] = '0;
    first_valid[0][MaxRefs-1:0] = avail;
    first_value[0][MaxRefs-1:0] = refs_in;
    for (int level = 1; level <= ScanLevels; level++) begin
      first_valid[level] = '0;
      first_value[level] = '0;
      for (int i = 0; i < (TreeLeaves >> level); i++) begin
        first_valid[level][i] = first_valid[level-1][2*i] | first_valid[level-1][2*i+1];
        first_value[level][i] = first_valid[level-1][2*i] ? first_value[level-1][2*i]
                                                          : first_value[level-1][2*i+1];
      end
    end
  end

  // Select per entry
  sample_t mid_grey;
  sample_t fallback;

  always_comb begin
    mid_grey = bit_depth_10 ? sample_t'(512) : sample_t'(128);
    fallback = first_valid[ScanLevels][0] ? first_value[ScanLevels][0] : mid_grey;
    for (int i = 0; i < MaxRefs; i++) begin
      if (!in_use[i]) refs_out[i] = '0;
      else if (scan_valid[ScanLevels][i]) refs_out[i] = scan_value[ScanLevels][i];
      else refs_out[i] = fallback;
    end
  end

endmodule
