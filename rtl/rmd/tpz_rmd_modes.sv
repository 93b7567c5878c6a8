// Rough modes of the searched PUs, candidate lists and rough-search MPMs
//
// We keep the best and second-best rough modes of every PU searched in the
// CTU, and the best modes of the left CTU's right column for the MPMs. A
// query builds a PU's list as a mode mask in two stages, the proposals in list
// order and then the first RMD_CAP distinct ones, because the candidates are
// sorted by cost and mode afterwards anyway. At most one neighbour, the
// pending PU, can still be in scoring. We count its best mode as a new one,
// so the mask holds every mode that is in the list whatever it turns out to
// be, and at most one mode is missing. That is the pending best mode, or the
// fallback when the list already holds it. A list missing nothing is flagged
// early.
module tpz_rmd_modes
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              clear,
    input logic                              save_left,
    input logic                              left_ctu,
    input logic [NumDepths-1:0][RmdCapW-1:0] rmd_cap,

    input logic              query,
    input logic [DepthW-1:0] query_depth,
    input logic [  PuKW-1:0] query_k,
    input logic              pending_valid,
    input logic [DepthW-1:0] pending_depth,
    input logic [  PuKW-1:0] pending_k,

    output logic                 list_valid,
    output logic  [NumModes-1:0] list_mask,
    output logic                 list_early,
    output mode_t                list_fallback,
    output logic  [  DepthW-1:0] list_wait_depth,
    output logic  [    PuKW-1:0] list_wait_k,
    output logic                 list_wait_done,
    output mode_t                list_wait_best,

    input  logic [DepthW-1:0]            mpm_depth,
    input  logic [  PuKW-1:0]            mpm_k,
    output logic [       2:0][ModeW-1:0] mpm,

    input logic               update,
    input logic  [DepthW-1:0] update_depth,
    input logic  [  PuKW-1:0] update_k,
    input mode_t              update_best,
    input mode_t              update_second,
    input logic               update_has_second
);

  localparam int unsigned Proposals = 28;
  localparam int unsigned FirstNeighbour = 12;
  localparam int unsigned ParentPus = int'(PuBase[4]);
  localparam int unsigned ParentW = $clog2(ParentPus);
  localparam int unsigned LeftPus = 31;
  localparam logic [4:0][4:0] LeftBase = {5'd15, 5'd7, 5'd3, 5'd1, 5'd0};
  localparam logic [10:0][ModeW-1:0] Seeds = {
    6'd30, 6'd22, 6'd14, 6'd6, 6'd34, 6'd18, 6'd2, 6'd26, 6'd10, 6'd1, 6'd0
  };

  // Rough modes of this CTU and the left CTU
  logic [NumPus-1:0] searched;
  mode_t [NumPus-1:0] best;
  mode_t [ParentPus-1:0] second;
  logic [ParentPus-1:0] has_second;
  logic [LeftPus-1:0] left_searched;
  mode_t [LeftPus-1:0] left_best;
  logic [PuIdxW-1:0] update_index;

  assign update_index = PuBase[update_depth] + PuIdxW'(update_k);

  function automatic logic [7:0] interleave(input logic [3:0] px, input logic [3:0] py);
    return {py[3], px[3], py[2], px[2], py[1], px[1], py[0], px[0]};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      searched <= '0;
      left_searched <= '0;
    end else begin
      if (clear) searched <= '0;
      else if (update) searched[update_index] <= 1'b1;
      if (save_left) begin
        for (int d = 0; d <= 4; d++) begin
          for (int row = 0; row < (d == 4 ? 16 : (1 << d)); row++) begin
            left_searched[int'(LeftBase[d])+row] <=
                searched[int'(PuBase[d])+int'(interleave(4'((d==4?16 : (1<<d))-1), 4'(row)))];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update) begin
      best[update_index] <= update_best;
      if (update_depth != 3'd4) begin
        second[ParentW'(update_index)] <= update_second;
        has_second[ParentW'(update_index)] <= update_has_second;
      end
    end
    if (save_left) begin
      for (int d = 0; d <= 4; d++) begin
        for (int row = 0; row < (d == 4 ? 16 : (1 << d)); row++) begin
          left_best[int'(LeftBase[d])+row] <=
              best[int'(PuBase[d])+int'(interleave(4'((d==4?16 : (1<<d))-1), 4'(row)))];
        end
      end
    end
  end

  // Lookups see an update of the same cycle
  function automatic logic is_searched(input logic [PuIdxW-1:0] index);
    return searched[index] || (update && update_index == index);
  endfunction

  function automatic mode_t best_of(input logic [PuIdxW-1:0] index);
    return (update && update_index == index) ? update_best : best[index];
  endfunction

  // Stage 1: proposals in list order
  logic [Proposals-1:0] prop_valid;
  logic [Proposals-1:0] prop_unknown;
  mode_t [Proposals-1:0] prop_mode;
  logic parent_ok;

  always_comb begin
    logic [3:0] px;
    logic [3:0] py;
    logic [3:0] last_unit;
    logic [PuIdxW-1:0] parent;
    mode_t p0;
    mode_t p1;
    logic p1_ok;
    logic [4:0][3:0] nx;
    logic [4:0][3:0] ny;
    logic [4:0] n_inside;

    px = {query_k[6], query_k[4], query_k[2], query_k[0]};
    py = {query_k[7], query_k[5], query_k[3], query_k[1]};
    last_unit = (query_depth == 3'd4) ? 4'd15 : 4'((1 << query_depth) - 1);
    parent = (query_depth == '0) ? '0 : PuBase[query_depth-3'd1] + PuIdxW'(query_k >> 2);
    parent_ok = query_depth != '0 && is_searched(parent);
    p0 = best_of(parent);
    if (update && update_index == parent) begin
      p1 = update_second;
      p1_ok = parent_ok && update_has_second;
    end else begin
      p1 = second[ParentW'(parent)];
      p1_ok = parent_ok && has_second[ParentW'(parent)];
    end

    prop_valid = '0;
    prop_unknown = '0;
    prop_mode = '0;
    prop_mode[0] = p0;
    prop_valid[0] = parent_ok;
    prop_mode[1] = p1;
    prop_valid[1] = p1_ok;
    prop_mode[2] = ModePlanar;
    prop_valid[2] = parent_ok;
    prop_mode[3] = ModeDc;
    prop_valid[3] = parent_ok;
    for (int distance = 1; distance <= 2; distance++) begin
      int base;
      base = 4 * distance;
      prop_mode[base] = ring_step(p0, -3'(distance));
      prop_mode[base+1] = ring_step(p0, 3'(distance));
      prop_mode[base+2] = ring_step(p1, -3'(distance));
      prop_mode[base+3] = ring_step(p1, 3'(distance));
      prop_valid[base] = parent_ok && p0 >= 6'd2;
      prop_valid[base+1] = parent_ok && p0 >= 6'd2;
      prop_valid[base+2] = p1_ok && p1 >= 6'd2;
      prop_valid[base+3] = p1_ok && p1 >= 6'd2;
    end

    // Left, above, above-left, above-right and below-left
    nx = {px - 4'd1, px + 4'd1, px - 4'd1, px, px - 4'd1};
    ny = {py + 4'd1, py - 4'd1, py - 4'd1, py - 4'd1, py};
    n_inside = {
      px != '0 && py != last_unit,
      px != last_unit && py != '0,
      px != '0 && py != '0,
      py != '0,
      px != '0
    };
    for (int n = 0; n < 5; n++) begin
      logic [7:0] z;
      logic [PuIdxW-1:0] index;
      z = interleave(nx[n], ny[n]);
      index = PuBase[query_depth] + PuIdxW'(z);
      prop_mode[FirstNeighbour+n] = best_of(index);
      prop_valid[FirstNeighbour+n] = parent_ok && n_inside[n] && z < query_k && is_searched(index);
      prop_unknown[FirstNeighbour+n] = parent_ok && n_inside[n] && z < query_k &&
          !is_searched(index) && pending_valid && pending_depth == query_depth && pending_k == z;
    end
    for (int s = 0; s < 11; s++) begin
      prop_mode[17+s]  = Seeds[s];
      prop_valid[17+s] = 1'b1;
    end
  end

  // MPM candidates: the left CTU counts, the CTU row above does not
  always_comb begin
    logic [3:0] px;
    logic [3:0] py;
    logic [PuIdxW-1:0] left_index;
    logic [PuIdxW-1:0] above_index;
    mode_t cand_left;
    mode_t cand_above;
    px = {mpm_k[6], mpm_k[4], mpm_k[2], mpm_k[0]};
    py = {mpm_k[7], mpm_k[5], mpm_k[3], mpm_k[1]};
    left_index = PuBase[mpm_depth] + PuIdxW'(interleave(px - 4'd1, py));
    above_index = PuBase[mpm_depth] + PuIdxW'(interleave(px, py - 4'd1));
    if (px != '0) cand_left = is_searched(left_index) ? best_of(left_index) : ModeDc;
    else if (left_ctu && left_searched[LeftBase[mpm_depth]+5'(py)]) begin
      cand_left = left_best[LeftBase[mpm_depth]+5'(py)];
    end else cand_left = ModeDc;
    cand_above = (py != '0 && is_searched(above_index)) ? best_of(above_index) : ModeDc;
    mpm = mpm_list(cand_left, cand_above);
  end

  logic s1_valid;
  logic [Proposals-1:0] s1_prop_valid;
  logic [Proposals-1:0] s1_prop_unknown;
  mode_t [Proposals-1:0] s1_prop_mode;
  logic [RmdCapW-1:0] s1_cap;
  logic [DepthW-1:0] s1_wait_depth;
  logic [PuKW-1:0] s1_wait_k;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid   <= 1'b0;
      list_valid <= 1'b0;
    end else begin
      s1_valid   <= query;
      list_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (query) begin
      s1_prop_valid <= prop_valid;
      s1_prop_unknown <= prop_unknown;
      s1_prop_mode <= prop_mode;
      s1_cap <= rmd_cap[query_depth];
      s1_wait_depth <= pending_depth;
      s1_wait_k <= pending_k;
    end
  end

  // Stage 2: first distinct proposals up to the cap, the pending mode counted
  // as new. Each rank is its own population count, to keep the ranks off a
  // 28-long carry chain, and a pending mode ahead lowers the cap instead.
  logic [Proposals-1:0] first;
  logic [Proposals-1:0][4:0] rank;
  logic [Proposals-1:0][4:0] cap_left;

  always_comb begin
    for (int i = 0; i < Proposals; i++) begin
      logic repeated;
      logic unknown_before;
      repeated = 1'b0;
      unknown_before = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (s1_prop_valid[j] && s1_prop_mode[j] == s1_prop_mode[i]) repeated = 1'b1;
        if (s1_prop_unknown[j]) unknown_before = 1'b1;
      end
      first[i] = s1_prop_valid[i] && !repeated;
      cap_left[i] = 5'(s1_cap) - 5'(unknown_before);
    end
    for (int i = 0; i < Proposals; i++) begin
      rank[i] = '0;
      for (int j = 0; j < i; j++) rank[i] = rank[i] + 5'(first[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      logic [NumModes-1:0] mask;
      logic early;
      mask  = '0;
      early = 1'b1;
      list_fallback <= '0;
      for (int i = 0; i < Proposals; i++) begin
        if (first[i] && rank[i] < cap_left[i]) mask[s1_prop_mode[i]] = 1'b1;
        if (first[i] && rank[i] == cap_left[i]) list_fallback <= s1_prop_mode[i];
        if (s1_prop_unknown[i] && rank[i] < 5'(s1_cap)) early = 1'b0;
      end
      list_mask <= mask;
      list_early <= early;
      list_wait_depth <= s1_wait_depth;
      list_wait_k <= s1_wait_k;
      list_wait_done <= update && update_depth == s1_wait_depth && update_k == s1_wait_k;
      list_wait_best <= update_best;
    end
  end

endmodule
