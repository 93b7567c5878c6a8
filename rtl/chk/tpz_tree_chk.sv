// Assertions on tpz_tree: handshakes, job IDs, commits, half ownership, nominal count
// The checker looks at a few fields of wide buses and ignores the rest
/* verilator lint_off UNUSEDSIGNAL */
module tpz_tree_chk
  import tpz_pkg::*;
#(
    parameter bit NominalCheck = 1'b1
) (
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

    input logic    [NumLanes-1:0] result_valid,
    input logic    [NumLanes-1:0] result_ready,
    input result_t [NumLanes-1:0] result,

    input logic    [NumLanes-1:0] commit_valid,
    input logic    [NumLanes-1:0] commit_ready,
    input commit_t [NumLanes-1:0] commit,
    input logic    [NumLanes-1:0] commit_done,

    input logic [NumLanes-1:0] fs_wr_en,
    input logic [NumLanes-1:0] fs_wr_half,
    input logic                fs_release,

    input logic      out_valid,
    input logic      out_ready,
    input ctu_done_t out_info,

    // Internal state of the unit
    input logic  [15:0] flight_busy,
    input logic         dl_wr_en,
    input logic         dl_wr_half,
    input logic         cur_half,
    input logic         rdo_sent,
    input logic         ctu_start,
    input logic  [ 1:0] staged_count,
    input logic         gather_valid,
    input logic         stage_move,
    input logic         map_edge_valid,
    input comp_e        map_edge_comp,
    input logic         map_copy_valid,
    input comp_e        map_copy_comp,
    input logic         map_ref_valid,
    input comp_e        map_ref_comp
);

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
  a_known :
  assert property (!$isunknown({ctu_in_valid, rdo_valid, out_valid, cand_en, cand_release}));

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    a_job_hold :
    assert property (job_valid[l] && !job_ready[l] |=> job_valid[l] && $stable(job[l]));
    a_commit_hold :
    assert property (commit_valid[l] && !commit_ready[l] |=> commit_valid[l] && $stable(commit[l]));
    a_lane_known :
    assert property (!$isunknown(
        {job_valid[l], result_valid[l], commit_valid[l], commit_done[l], fs_wr_en[l]}
    ));

    // Jobs go out after the CTU start, to the half being coded, and come back under their own ID
    a_job_after_start :
    assert property (!(job_valid[l] && !rdo_sent));
    a_job_id :
    assert property (!(job_valid[l] && job[l].id[JobIdW-1:4] != '0));
    a_result_in_flight :
    assert property (!(result_valid[l] && (result[l].id[JobIdW-1:4] != '0
        || !flight_busy[result[l].id[3:0]])));
    a_commit_half :
    assert property (!(commit_valid[l] && commit[l].fs_half != cur_half));

    // A result waits only while the other lane's result is taken
    a_result_ready :
    assert property (!(result_valid[l] && !result_ready[l]
        && !(result_valid[1-l] && result_ready[1-l])));
  end

  // Request queue: gathered samples are read once, so the queue must have room.
  // An edge write or a reference request may meet a map copy only in another
  // component, because they share the banks' ports.
  a_staged_room :
  assert property (!(gather_valid && staged_count == 2'd2 && !stage_move));
  a_staged_count :
  assert property (staged_count != 2'd3);
  a_map_write_alone :
  assert property (!(map_edge_valid && map_copy_valid && map_edge_comp == map_copy_comp));
  a_map_read_alone :
  assert property (!(map_ref_valid && map_copy_valid && map_ref_comp == map_copy_comp));

  // Commits: done pulses match accepted commits, lane by lane
  logic [NumLanes-1:0][4:0] open_commits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_commits <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        open_commits[l] <= open_commits[l] + {4'd0, commit_valid[l] && commit_ready[l]}
            - {4'd0, commit_done[l]};
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_commit
    a_done_open :
    assert property (!(commit_done[l] && open_commits[l] == '0));
  end

  // Candidate half released once per CTU, with at most the next CTU taken ahead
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
  assert property (!(ctu_in_valid && ctu_in_ready && taken - released > 16'd1));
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

  for (genvar l = 0; l < NumLanes; l++) begin : g_owner
    a_fs_wr_not_owned :
    assert property (!(fs_wr_en[l] && out_owns[fs_wr_half[l]]));
  end

  // Real cycles from the first job of a CTU to its last result, against the
  // nominal count that comes with the CTU. The next CTU is taken while this
  // one runs, so the count restarts at the CTU start.
  logic counting;
  logic [31:0] elapsed;
  logic [31:0] real_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting    <= 1'b0;
      elapsed     <= '0;
      real_cycles <= '0;
    end else begin
      if (ctu_start) begin
        counting    <= 1'b0;
        real_cycles <= '0;
      end else if (!counting && (job_valid & job_ready) != '0) begin
        counting    <= 1'b1;
        elapsed     <= 32'd1;
        real_cycles <= 32'd1;
      end else if (counting) begin
        elapsed <= elapsed + 32'd1;
        if ((result_valid & result_ready) != '0) real_cycles <= elapsed + 32'd1;
      end
    end
  end

  if (NominalCheck) begin : g_nominal
    a_nominal :
    assert property (!(out_valid && !$past(
        out_valid
    ) && out_info.nominal != '1 && real_cycles > 32'(out_info.nominal)));
  end

  // Cover points
  c_handover_while_read :
  cover property (out_valid && out_ready && out_owns[!out_info.fs_half]);
  c_both_lanes_commit :
  cover property (commit_valid == 2'b11);
  c_both_results :
  cover property (result_valid == 2'b11);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
