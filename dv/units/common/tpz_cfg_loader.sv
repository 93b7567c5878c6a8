// Configuration ring and rate tables of a unit testbench, written from flat ports in place of tpz_ctl
module tpz_cfg_loader
  import tpz_pkg::*;
(
    input logic clk,

    // Ring entry write
    input logic cfg_write,
    input tag_t cfg_tag,
    input cfg_t cfg_entry,

    // Rate table write: field 0 LAMBDA_RDO, 1 LAMBDA_RMD, 2 COST
    input logic                  table_write,
    input logic                  table_bank,
    input logic [           1:0] table_field,
    input logic [           5:0] table_index,
    input logic [LambdaRdoW-1:0] table_value,

    tpz_cfg_if.ctl cfg
);

  // The testbench writes the ring and the tables while reset is held, so they need no reset.
  for (genvar i = 0; i < RingDepth; i++) begin : g_ring
    always_ff @(posedge clk) begin
      if (cfg_write && cfg_tag == tag_t'(i)) begin
        cfg.ring[i] <= cfg_entry;
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_tables
    always_ff @(posedge clk) begin
      if (table_write && table_bank == 1'(b)) begin
        case (table_field)
          2'd0: cfg.tables[b].lambda_rdo[table_index] <= table_value;
          2'd1: cfg.tables[b].lambda_rmd[table_index] <= table_value[LambdaRmdW-1:0];
          default: cfg.tables[b].cost[table_index] <= table_value[CostW-1:0];
        endcase
      end
    end
  end

endmodule
