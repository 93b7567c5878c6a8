// Assertions for tpz_pre
module tpz_pre_chk
  import tpz_pkg::*;
#(
    parameter int unsigned CtuBudget = 800
) (
    input logic clk,
    input logic rst_n,

    input logic      in_valid,
    input logic      in_ready,
    input ctu_desc_t in_desc,

    input logic      out_valid,
    input logic      out_ready,
    input ctu_desc_t out_desc,
    input pre_res_t  out_pre,

    input logic               ds_en,
    input logic [DsAddrW-1:0] ds_addr
);

  // Handshakes
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_desc
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ) && $stable(
      out_pre
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, in_ready, ds_en}));

  a_ds_range :
  assert property (@(posedge clk) disable iff (!rst_n) ds_en |-> ds_addr < DsAddrW'(DsWords));

  // Result invariants
  logic result_ok;

  always_comb begin
    result_ok = 1'b1;
    for (int r = 0; r < 16; r++) begin
      if (out_pre.region_empty[r]) begin
        if (out_pre.depth_min[r] != '0 || out_pre.depth_two[r] || out_pre.tu_depth_max[r] != '0)
          result_ok = 1'b0;
      end
      if (out_pre.depth_min[r] > 3'd4) result_ok = 1'b0;
      if (out_pre.depth_two[r] && out_pre.depth_min[r] > 3'd3) result_ok = 1'b0;
      if (out_pre.tu_depth_max[r] > 2'd2) result_ok = 1'b0;
    end
    for (int h = 0; h < 5; h++) begin
      if (out_pre.seed[h][0] >= ModeW'(NumModes) || out_pre.seed[h][1] >= ModeW'(NumModes))
        result_ok = 1'b0;
      if (out_pre.seed[h][0] == out_pre.seed[h][1]) result_ok = 1'b0;
    end
  end

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> result_ok);

  // Cycle budget from accept to result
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
