// Assertions on tpz_tree: handshakes, lane FIFOs, reference readiness, half ownership
// The checker looks at a few fields of wide buses and ignores the rest
/* verilator lint_off UNUSEDSIGNAL */
module tpz_tree_chk
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      ctu_in_valid,
    input logic      ctu_in_ready,
    input ctu_desc_t ctu_in_desc,
    input logic      ctu_in_cand_half,

    input logic cand_en,
    input logic cand_release,

    input logic      rdo_valid,
    input logic      rdo_ready,
    input ctu_desc_t rdo_desc,

    input logic [NumLanes-1:0] job_valid,
    input logic [NumLanes-1:0] job_ready,
    input job_t [NumLanes-1:0] job,

    input logic [NumLanes-1:0] result_valid,
    input logic [NumLanes-1:0] result_ready,
    input result_t [NumLanes-1:0] result,

    input logic [NumLanes-1:0] fs_wr_en,
    input logic [NumLanes-1:0] fs_wr_half,
    input logic                fs_release,

    input logic      out_valid,
    input logic      out_ready,
    input ctu_done_t out_info,

    // Internal state of the unit
    input logic      [NumLanes-1:0]      flight_push,
    input logic      [NumLanes-1:0]      flight_pop,
    input logic      [NumLanes-1:0]      flight_full,
    input logic      [NumLanes-1:0]      flight_empty,
    input logic      [NumLanes-1:0][7:0] flight_head_id,
    input logic                          dl_wr_en,
    input logic                          dl_wr_half,
    input logic      [  WidthW-1:2]      width,
    input logic      [ HeightW-1:2]      height,
    input ctu_desc_t                     desc
);

  localparam int unsigned Depth = 16;

  // Handshakes
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ctu_in_hold :
  assert property (ctu_in_valid && !ctu_in_ready |=> ctu_in_valid && $stable(
      ctu_in_desc
  ) && $stable(
      ctu_in_cand_half
  ));
  a_rdo_hold :
  assert property (rdo_valid && !rdo_ready |=> rdo_valid && $stable(rdo_desc));
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_info));
  a_ctu_in_known :
  assert property (!$isunknown(ctu_in_valid));
  a_rdo_known :
  assert property (!$isunknown(rdo_valid));
  a_out_known :
  assert property (!$isunknown(out_valid));
  a_cand_known :
  assert property (!$isunknown({cand_en, cand_release}));

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    a_job_hold :
    assert property (job_valid[l] && !job_ready[l] |=> job_valid[l] && $stable(job[l]));
    a_result_hold :
    assert property (result_valid[l] && !result_ready[l] |=> result_valid[l] && $stable(result[l]));
    a_job_known :
    assert property (!$isunknown(job_valid[l]));
    a_result_known :
    assert property (!$isunknown(result_valid[l]));
    a_fs_wr_known :
    assert property (!$isunknown(fs_wr_en[l]));

    // In-flight FIFOs
    a_flight_overflow :
    assert property (!(flight_push[l] && flight_full[l]));
    a_flight_underflow :
    assert property (!(flight_pop[l] && flight_empty[l]));
    a_result_order :
    assert property (result_valid[l] && result_ready[l] |-> result[l].id == flight_head_id[l]);
  end

  // Candidate half released once per CTU
  logic [15:0] taken;
  logic [15:0] released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken    <= '0;
      released <= '0;
    end else begin
      if (ctu_in_valid && ctu_in_ready) taken <= taken + 16'd1;
      if (cand_release) released <= released + 16'd1;
    end
  end

  a_release_once :
  assert property (!(cand_release && released == taken));
  a_release_before_next :
  assert property (!(ctu_in_valid && ctu_in_ready && released != taken));
  a_read_while_held :
  assert property (!(cand_en && released == taken));

  // Final store halves held by tpz_out
  logic [1:0] out_owns;
  logic oldest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_owns <= '0;
      oldest   <= 1'b0;
    end else begin
      if (fs_release) begin
        out_owns[oldest] <= 1'b0;
        oldest <= !oldest;
      end
      if (out_valid && out_ready) out_owns[out_info.fs_half] <= 1'b1;
    end
  end

  a_handover_free :
  assert property (!(out_valid && out_ready && out_owns[out_info.fs_half]));
  a_release_owned :
  assert property (!(fs_release && !out_owns[oldest]));
  a_dl_not_owned :
  assert property (!(dl_wr_en && out_owns[dl_wr_half]));
  a_dl_count :
  assert property (!(out_valid && out_info.dl_count == '0));

  // Cover points
  c_handover_while_read :
  cover property (out_valid && out_ready && out_owns[!out_info.fs_half]);
  c_both_halves_in_use :
  cover property ((fs_wr_en[0] && out_owns[!fs_wr_half[0]])
      || (fs_wr_en[1] && out_owns[!fs_wr_half[1]]));

  for (genvar l = 0; l < NumLanes; l++) begin : g_owner
    a_fs_wr_not_owned :
    assert property (!(fs_wr_en[l] && out_owns[fs_wr_half[l]]));
    a_job_not_owned :
    assert property (!(job_valid[l] && job_ready[l] && out_owns[job[l].fs_half]));
  end

  // Scoreboard of final 4x4 blocks per component, from results alone
  logic [255:0] final_luma;
  logic [63:0] final_cb;
  logic [63:0] final_cr;
  job_t issued[NumLanes][Depth];
  logic [3:0] issue_wr[NumLanes];
  logic [3:0] issue_rd[NumLanes];

  function automatic logic [7:0] zscan(input int col4, input int row4);
    logic [3:0] col;
    logic [3:0] row;
    col = 4'(col4);
    row = 4'(row4);
    return {row[3], col[3], row[2], col[2], row[1], col[1], row[0], col[0]};
  endfunction

  function automatic logic is_final(input comp_e comp, input int col4, input int row4);
    if (comp == CompY) return final_luma[row4*16+col4];
    if (comp == CompCb) return final_cb[row4*8+col4];
    return final_cr[row4*8+col4];
  endfunction

  // A neighbour inside the CTU and the picture that precedes the block in
  // z-scan must have its result in before the job leaves.
  function automatic logic refs_missing(input job_t j);
    int shift;
    int plane_units;
    int cols4;
    int rows4;
    int x4;
    int y4;
    int span;
    logic [7:0] cur_z;
    logic absent;
    shift = (j.comp == CompY) ? 0 : 1;
    plane_units = 16 >> shift;
    cols4 = (int'(width) >> shift) - int'(desc.ctu_x) * plane_units;
    rows4 = (int'(height) >> shift) - int'(desc.ctu_y) * plane_units;
    x4 = int'(j.x4);
    y4 = int'(j.y4);
    span = 2 << (int'(j.log2_size) - 2);
    cur_z = zscan(x4 << shift, y4 << shift);
    absent = 1'b0;
    for (int u = -1; u < span; u++) begin
      int col;
      int row;
      // left column and corner
      col = x4 - 1;
      row = y4 + u;
      if (col >= 0 && row >= 0 && row < plane_units && row < rows4 && zscan(
              col << shift, row << shift
          ) < cur_z && !is_final(
              j.comp, col, row
          )) begin
        absent = 1'b1;
      end
      // above row
      col = x4 + u;
      row = y4 - 1;
      if (u >= 0 && row >= 0 && col < plane_units && col < cols4 && zscan(
              col << shift, row << shift
          ) < cur_z && !is_final(
              j.comp, col, row
          )) begin
        absent = 1'b1;
      end
    end
    return absent;
  endfunction

  logic [NumLanes-1:0] missing;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) missing[l] = refs_missing(job[l]);
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_ready
    a_refs_final :
    assert property (!(job_valid[l] && job_ready[l] && missing[l]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NumLanes; l++) begin
        issue_wr[l] <= '0;
        issue_rd[l] <= '0;
      end
      final_luma <= '0;
      final_cb   <= '0;
      final_cr   <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (job_valid[l] && job_ready[l]) begin
          issued[l][issue_wr[l]] <= job[l];
          issue_wr[l] <= issue_wr[l] + 4'd1;
        end
        if (result_valid[l] && result_ready[l]) begin
          job_t done;
          int   span;
          done = issued[l][issue_rd[l]];
          span = 1 << (int'(done.log2_size) - 2);
          issue_rd[l] <= issue_rd[l] + 4'd1;
          for (int row = int'(done.y4); row < int'(done.y4) + span; row++) begin
            for (int col = int'(done.x4); col < int'(done.x4) + span; col++) begin
              if (done.comp == CompY) final_luma[row*16+col] <= 1'b1;
              else if (done.comp == CompCb) final_cb[row*8+col] <= 1'b1;
              else final_cr[row*8+col] <= 1'b1;
            end
          end
        end
      end
      if (ctu_in_valid && ctu_in_ready) begin
        final_luma <= '0;
        final_cb   <= '0;
        final_cr   <= '0;
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
