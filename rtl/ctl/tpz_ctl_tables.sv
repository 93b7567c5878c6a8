// Two banks of rate tables behind the APB window at 0x400 and 0x800.
// Every entry is a register reset to the generated defaults, so every unit
// sees both banks in full. A write merges the strobed byte lanes into the
// addressed entry and takes effect in the next cycle.
module tpz_ctl_tables
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ 9:0] word_addr,
    input  logic        write,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        hit,
    output logic [31:0] rdata,

    output tables_t tables[NumBanks]
);
  import tpz_ctl_defaults_pkg::DefaultTables;

  localparam int unsigned CostsPerWord = 4;
  localparam int unsigned CostWords = NumCosts / CostsPerWord;
  localparam int unsigned IndexW = 6;

  typedef logic [CostsPerWord-1:0][CostW-1:0] cost_word_t;

  typedef enum logic [1:0] {
    RegionLambdaRdo = 2'd0,
    RegionLambdaRmd = 2'd1,
    RegionCost = 2'd2,
    RegionNone = 2'd3
  } region_e;

  logic bank_hit;
  logic bank;
  region_e region;
  logic [IndexW-1:0] index;
  logic [31:0] lane_mask;
  logic [31:0] merged;

  // Address decode
  assign bank_hit = word_addr[9:8] == 2'b01 || word_addr[9:8] == 2'b10;
  assign bank = word_addr[9];
  assign region = region_e'(word_addr[7:6]);
  assign index = word_addr[5:0];

  always_comb begin
    unique case (region)
      RegionLambdaRdo, RegionLambdaRmd: hit = bank_hit && index < IndexW'(NumQps);
      RegionCost: hit = bank_hit && index < IndexW'(CostWords);
      RegionNone: hit = 1'b0;
    endcase
  end

  // Read
  always_comb begin
    rdata = '0;
    if (hit) begin
      unique case (region)
        RegionLambdaRdo: rdata[LambdaRdoW-1:0] = tables[bank].lambda_rdo[index];
        RegionLambdaRmd: rdata[LambdaRmdW-1:0] = tables[bank].lambda_rmd[index];
        RegionCost: rdata = 32'(tables[bank].cost[index*CostsPerWord+:CostsPerWord]);
        RegionNone: ;
      endcase
    end
  end

  // Write
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) lane_mask[8*lane+:8] = {8{wstrb[lane]}};
  end

  assign merged = (rdata & ~lane_mask) | (wdata & lane_mask);

  // Every entry is written under its own constant-index enable. A write with a
  // variable index synthesized to a per-bit decoder of over twice the size.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) tables[b] <= DefaultTables;
    end else if (write && hit) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned q = 0; q < NumQps; q++) begin
          if (bank == b[0] && index == IndexW'(q)) begin
            if (region == RegionLambdaRdo) tables[b].lambda_rdo[q] <= merged[LambdaRdoW-1:0];
            if (region == RegionLambdaRmd) tables[b].lambda_rmd[q] <= merged[LambdaRmdW-1:0];
          end
        end
        for (int unsigned k = 0; k < CostWords; k++) begin
          if (bank == b[0] && index == IndexW'(k) && region == RegionCost) begin
            tables[b].cost[k*CostsPerWord+:CostsPerWord] <= cost_word_t'(merged);
          end
        end
      end
    end
  end

endmodule
