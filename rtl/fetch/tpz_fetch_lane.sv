// Fetch row writer for one CTU of a segment: writes a padded row into its source slot one
// 32-sample word per cycle, and on odd rows the matching downsampled word into the
// companion. The last row of a plane is written again for every row below the picture.
module tpz_fetch_lane
  import tpz_pkg::*;
  import tpz_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    load,
    input row_kind_e                               load_kind,
    input logic      [      RowW-1:0]              load_row,
    input logic                                    load_pad,
    input logic                                    load_ctu_end,
    input slot_t                                   load_slot,
    input logic      [RowSamples-1:0][SampleW-1:0] load_data,

    output logic busy_next,
    output logic ctu_done,

    output logic                 src_we,
    output slot_t                src_slot,
    output logic  [SrcAddrW-1:0] src_addr,
    output logic  [SrcWordW-1:0] src_wdata,
    output logic                 ds_we,
    output logic  [ DsAddrW-1:0] ds_addr,
    output logic  [ DsWordW-1:0] ds_wdata
);

  logic busy_q;
  row_kind_e kind_q;
  logic [RowW-1:0] row_q;
  logic [RowW-1:0] end_row_q;
  logic word_q;
  logic ctu_end_q;
  slot_t slot_q;
  logic [RowSamples-1:0][SampleW-1:0] data_q;
  logic [1:0][DsWordSamples-1:0][HsumW-1:0] even_sum_q;

  logic two_words;
  logic last_word;
  logic finishing;
  logic [SrcWordSamples-1:0][SampleW-1:0] word_data;
  logic [DsWordSamples-1:0][HsumW-1:0] pair_sum;
  logic [DsWordSamples-1:0][SampleW-1:0] ds_word;

  assign two_words = (kind_q == RowY) || (kind_q == RowCbCr);
  assign last_word = !two_words || word_q;
  assign finishing = busy_q && last_word && (row_q == end_row_q);
  assign busy_next = busy_q && !finishing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      ctu_done <= 1'b0;
    end else begin
      ctu_done <= finishing && ctu_end_q;
      if (load) busy_q <= 1'b1;
      else if (finishing) busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) data_q <= load_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q <= RowY;
      row_q <= '0;
      end_row_q <= '0;
      word_q <= 1'b0;
      ctu_end_q <= 1'b0;
      slot_q <= '0;
    end else if (load) begin
      kind_q <= load_kind;
      row_q <= load_row;
      word_q <= 1'b0;
      ctu_end_q <= load_ctu_end;
      slot_q <= load_slot;
      if (!load_pad) end_row_q <= load_row;
      else if (load_kind == RowY) end_row_q <= RowW'(CtuSize - 1);
      else end_row_q <= RowW'(CtuSize / 2 - 1);
    end else if (busy_q) begin
      if (!last_word) begin
        word_q <= 1'b1;
      end else begin
        word_q <= 1'b0;
        row_q  <= row_q + 1'b1;
      end
    end
  end

  // Word and its downsampled half
  assign word_data = (two_words && word_q) ? data_q[RowSamples-1:SrcWordSamples] :
      data_q[SrcWordSamples-1:0];

  always_comb begin
    for (int unsigned j = 0; j < DsWordSamples; j++) begin
      logic [HsumW:0] total;
      pair_sum[j] = HsumW'(word_data[2*j]) + HsumW'(word_data[2*j+1]);
      total = (HsumW + 1)'(even_sum_q[word_q][j]) + (HsumW + 1)'(pair_sum[j]) + (HsumW + 1)'(2'd2);
      ds_word[j] = SampleW'(total >> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && !row_q[0]) even_sum_q[word_q] <= pair_sum;
  end

  // Slot and companion writes
  assign src_we = busy_q;
  assign src_slot = slot_q;
  assign src_wdata = word_data;
  assign ds_we = busy_q && row_q[0];
  assign ds_wdata = ds_word;

  always_comb begin
    unique case (kind_q)
      RowY: begin
        src_addr = {1'b0, row_q, word_q};
        ds_addr  = {1'b0, row_q[RowW-1:1], word_q};
      end
      RowCb: begin
        src_addr = SrcAddrW'(SrcCbBase) + SrcAddrW'(row_q);
        ds_addr  = DsAddrW'(DsCbBase) + DsAddrW'(row_q[RowW-1:1]);
      end
      RowCr: begin
        src_addr = SrcAddrW'(SrcCrBase) + SrcAddrW'(row_q);
        ds_addr  = DsAddrW'(DsCrBase) + DsAddrW'(row_q[RowW-1:1]);
      end
      RowCbCr: begin
        src_addr = SrcAddrW'(word_q ? SrcCrBase : SrcCbBase) + SrcAddrW'(row_q);
        ds_addr  = DsAddrW'(word_q ? DsCrBase : DsCbBase) + DsAddrW'(row_q[RowW-1:1]);
      end
    endcase
  end

endmodule
