// Assertions for tpz_rmd
module tpz_rmd_chk
  import tpz_pkg::*;
#(
    parameter int unsigned CtuBudget = 2900
) (
    input logic clk,
    input logic rst_n,

    input logic      in_valid,
    input logic      in_ready,
    input ctu_desc_t in_desc,
    input pre_res_t  in_pre,

    input logic      out_valid,
    input logic      out_ready,
    input ctu_desc_t out_desc,
    input pre_res_t  out_pre,
    input logic      out_half,

    input logic                src_en,
    input logic [SrcAddrW-1:0] src_addr,

    input logic              cand_en,
    input logic              cand_half,
    input logic              cand_release,
    input logic [PuIdxW-1:0] cand_pu,

    input logic       store_wr_en,
    input logic       wr_half,
    input logic [1:0] half_busy
);

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_desc
  ) && $stable(
      in_pre
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ) && $stable(
      out_pre
  ) && $stable(
      out_half
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, in_ready, src_en}));

  // Read ports
  a_src_range :
  assert property (@(posedge clk) disable iff (!rst_n) src_en |-> src_addr < SrcAddrW'(SrcWords));

  a_cand_range :
  assert property (@(posedge clk) disable iff (!rst_n) cand_en |-> cand_pu < PuIdxW'(NumPus));

  // Candidate store halves
  a_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) store_wr_en |-> !half_busy[wr_half]);

  a_handover_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !half_busy[out_half]);

  a_release_busy_half :
  assert property (@(posedge clk) disable iff (!rst_n) cand_release |-> half_busy[cand_half]);

  a_read_handed_half :
  assert property (@(posedge clk) disable iff (!rst_n) cand_en |-> half_busy[cand_half]);

  // Cycle budget from accept to handover
  logic busy;
  logic [15:0] cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      cycles <= '0;
    end else if (in_valid && in_ready) begin
      busy   <= 1'b1;
      cycles <= '0;
    end else if (out_valid) begin
      busy <= 1'b0;
    end else if (busy) begin
      cycles <= cycles + 16'd1;
    end
  end

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> cycles < 16'(CtuBudget));

endmodule
