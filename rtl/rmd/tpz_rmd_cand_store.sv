// Double-buffered candidate store between the rough search and tpz_tree
//
// Each half holds one cand_t per PU of a CTU and the rough split choice of
// its CUs of depths 0 to 2. A written bit per entry lets a half be emptied in
// one cycle at the start of a CTU: entries the search does not write read
// back as zero, which is a count of zero, and choices read back as
// NarrowNone. The CUs narrowed to their split in the half being read also go
// out as one vector, for the reserves of tpz_tree.
module tpz_rmd_cand_store
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               clear,
    input logic               clear_half,
    input logic               wr_en,
    input logic               wr_half,
    input logic  [PuIdxW-1:0] wr_pu,
    input cand_t              wr_entry,

    input logic                    choice_wr_en,
    input logic    [NarrowPuW-1:0] choice_wr_pu,
    input narrow_e                 choice_wr_value,

    tpz_cand_rd_if.store cand_rd
);

  localparam int unsigned Depth = 2 * NumPus;
  localparam int unsigned AddrW = $clog2(Depth);

  function automatic logic [AddrW-1:0] address(input logic half, input logic [PuIdxW-1:0] pu);
    return half ? AddrW'(pu) + AddrW'(NumPus) : AddrW'(pu);
  endfunction

  // Entry written since the half was cleared
  logic [1:0][NumPus-1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else begin
      if (clear) written[clear_half] <= '0;
      if (wr_en) written[wr_half][wr_pu] <= 1'b1;
    end
  end

  // Rough split choices, written into the same half as the entries
  narrow_e [1:0][NarrowPus-1:0] choices;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int pu = 0; pu < NarrowPus; pu++) begin
        choices[0][pu] <= NarrowNone;
        choices[1][pu] <= NarrowNone;
      end
    end else begin
      if (clear) begin
        for (int pu = 0; pu < NarrowPus; pu++) choices[clear_half][pu] <= NarrowNone;
      end
      if (choice_wr_en) choices[wr_half][choice_wr_pu] <= choice_wr_value;
    end
  end

  // Read side
  logic rd_written;
  cand_t rd_word;
  narrow_e rd_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_written <= 1'b0;
      rd_choice  <= NarrowNone;
    end else if (cand_rd.en) begin
      rd_written <= written[cand_rd.half][cand_rd.pu];
      rd_choice <= (cand_rd.pu < PuIdxW'(NarrowPus)) ?
          choices[cand_rd.half][NarrowPuW'(cand_rd.pu)] : NarrowNone;
    end
  end

  tpz_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(cand_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(address(wr_half, wr_pu)),
      .wr_data(wr_entry),
      .rd_en  (cand_rd.en),
      .rd_addr(address(cand_rd.half, cand_rd.pu)),
      .rd_data(rd_word)
  );

  assign cand_rd.rdata  = rd_written ? rd_word : '0;
  assign cand_rd.narrow = rd_choice;

  always_comb begin
    for (int pu = 0; pu < NarrowPus; pu++) begin
      cand_rd.narrowed_split[pu] = choices[cand_rd.half][pu] == NarrowSplit;
    end
  end

endmodule
