// Final store writes of a lane, one 4x4 block a cycle.
// Word w of a job leaves three cycles after beat w arrives, which keeps one word
// per cycle for both 16x16 and 8x8 jobs and never lets two jobs overlap. The last
// seven beats are kept because a word can need rows up to six beats old.
module tpz_rdo_fs_write
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input beat_t                            beat_in,
    input place_t                           place_in,
    input sample_t          [BeatElems-1:0] recon_in,
    input coef_t            [BeatElems-1:0] level_in,
          tpz_fs_wr_if.lane                 fs_wr
);

  localparam int unsigned History = 7;
  localparam int unsigned WordLag = 3;

  beat_t beat_q[1:History-1];
  place_t place_q[1:History-1];
  sample_t [History-1:1][BeatElems-1:0] recon_q;
  coef_t [History-1:1][BeatElems-1:0] level_q;

  sample_t [History-1:0][BeatElems-1:0] recon_hist;
  coef_t [History-1:0][BeatElems-1:0] level_hist;

  // Beat history, entry 0 is the beat arriving now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 1; age < History; age++) beat_q[age] <= '0;
    end else begin
      beat_q[1] <= beat_in;
      for (int age = 2; age < History; age++) beat_q[age] <= beat_q[age-1];
    end
  end

  always_ff @(posedge clk) begin
    place_q[1] <= place_in;
    recon_q[1] <= recon_in;
    level_q[1] <= level_in;
    for (int age = 2; age < History; age++) begin
      place_q[age] <= place_q[age-1];
      recon_q[age] <= recon_q[age-1];
      level_q[age] <= level_q[age-1];
    end
  end

  always_comb begin
    recon_hist = {recon_q, recon_in};
    level_hist = {level_q, level_in};
  end

  // Word assembly
  logic word_valid;
  logic word_wide;
  logic [BeatIdxW-1:0] word_index;
  place_t word_place;
  logic [1:0] strip;
  logic [1:0] column;
  logic [BlkReconW-1:0] word_recon;
  logic [BlkLevelW-1:0] word_levels;
  logic [FsAddrW-1:0] word_addr;

  assign word_valid = beat_q[WordLag].valid;
  assign word_wide  = beat_q[WordLag].log2_size == 3'd4;
  assign word_index = beat_q[WordLag].index;
  assign word_place = place_q[WordLag];

  always_comb begin
    logic [3:0] by;
    logic [3:0] bx;
    if (word_wide) begin
      strip  = word_index[3:2];
      column = word_index[1:0];
    end else begin
      strip  = {1'b0, word_index[1]};
      column = {1'b0, word_index[0]};
    end

    for (int k = 0; k < 4; k++) begin
      int age;
      int offset;
      if (word_wide) begin
        age = WordLag + int'(column) - k;
        offset = 4 * int'(column);
      end else begin
        age = (k < 2) ? WordLag + int'(column) : WordLag + int'(column) - 1;
        offset = 4 * int'(column) + 8 * (k % 2);
      end
      for (int s = 0; s < 4; s++) begin
        word_recon[SampleW*(4*k+s)+:SampleW] = recon_hist[age][offset+s];
        word_levels[LevelW*(4*k+s)+:LevelW]  = level_hist[age][offset+s];
      end
    end

    by = word_place.y4 + 4'(strip);
    bx = word_place.x4 + 4'(column);
    case (word_place.comp)
      CompY:   word_addr = {1'b0, by, bx};
      CompCb:  word_addr = FsAddrW'(FsCbBase) + {2'b0, by[2:0], bx[2:0]};
      default: word_addr = FsAddrW'(FsCrBase) + {2'b0, by[2:0], bx[2:0]};
    endcase
  end

  // Write port
  always_ff @(posedge clk) begin
    if (!rst_n) fs_wr.en <= 1'b0;
    else fs_wr.en <= word_valid && word_place.write_fs;
    fs_wr.half   <= word_place.fs_half;
    fs_wr.addr   <= word_addr;
    fs_wr.recon  <= word_recon;
    fs_wr.levels <= word_levels;
  end

endmodule
