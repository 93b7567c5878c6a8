// Distortion and rate sums per scratch slot, luma 0 to 3 and chroma 4 to 7,
// with the coded block flags of each slot and the jobs still in flight on it.
// Speculative jobs are left out, because the NxN unit keeps their results.
module tpz_tree_acc
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // A luma setup also clears the luma flags, a chroma clear its own flags
    input logic                    luma_setup,
    input logic [ScratchSlots-1:0] luma_clear,
    input logic [ScratchSlots-1:0] chroma_clear,

    // Issued jobs and their results
    input logic        issue,
    input comp_e       issue_comp,
    input logic  [1:0] issue_slot,
    input logic        issue_spec,
    input logic        done_valid,
    // The loop slot fields are for the NxN unit alone
    /* verilator lint_off UNUSEDSIGNAL */
    input done_t       done,
    /* verilator lint_on UNUSEDSIGNAL */

    // A chosen luma split moves its trial flags to slot 0
    input logic       split_copy,
    input logic [1:0] split_block,

    output logic [     NumAccs-1:0][   DistW-1:0]       acc_dist,
    output logic [     NumAccs-1:0][CostSumW-1:0]       acc_rate,
    output logic [     NumAccs-1:0][         3:0]       acc_pending,
    output logic [ScratchSlots-1:0][        15:0]       luma_cbf,
    output logic [ScratchSlots-1:0][         1:0][15:0] chroma_cbf
);

  // Sums and flags
  always_ff @(posedge clk) begin
    for (int s = 0; s < ScratchSlots; s++) begin
      if (luma_clear[s]) begin
        acc_dist[s] <= '0;
        acc_rate[s] <= '0;
      end
      if (chroma_clear[s]) begin
        acc_dist[ScratchSlots+s] <= '0;
        acc_rate[ScratchSlots+s] <= '0;
        chroma_cbf[s] <= '0;
      end
      if (luma_setup) luma_cbf[s] <= '0;
    end
    if (done_valid && !done.spec) begin
      logic [AccW-1:0] a;
      a = {done.comp != CompY, done.slot};
      acc_dist[a] <= acc_dist[a] + DistW'(done.sse);
      acc_rate[a] <= acc_rate[a] + CostSumW'(done.rate);
      if (done.comp == CompY) luma_cbf[done.slot][done.cbf_idx] <= done.cbf;
      else chroma_cbf[done.slot][done.comp==CompCr][done.cbf_idx] <= done.cbf;
    end
    if (split_copy) begin
      for (int j = 0; j < 4; j++) begin
        luma_cbf[0][{split_block, 2'(j)}] <= luma_cbf[3][{split_block, 2'(j)}];
      end
    end
  end

  // Jobs in flight. A comparison takes each entry as soon as the jobs of its
  // slot are back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_pending <= '0;
    end else begin
      for (int a = 0; a < NumAccs; a++) begin
        logic issued;
        logic returned;
        issued   = issue && !issue_spec && AccW'(a) == {issue_comp != CompY, issue_slot};
        returned = done_valid && !done.spec && AccW'(a) == {done.comp != CompY, done.slot};
        acc_pending[a] <= acc_pending[a] + 4'(issued) - 4'(returned);
      end
    end
  end

endmodule
