// Hadamard SATD of the rough search, one 32-sample residual beat per cycle
//
// Rows are transformed horizontally in groups of 8 as they arrive and folded
// into the vertical transform by signed accumulation per 8x8 block of the
// current strip of eight rows, so no transpose buffer is needed. When a strip
// is complete its coefficients are summed in absolute value, rounded per block
// and added to the candidate's total, reported with the candidate's last beat.
// A 4x4 beat holds two whole blocks and takes a short path of two stages.
module tpz_rmd_satd
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        res_valid,
    input cand_tag_t   res_tag,
    input beat_resid_t res,

    output logic                  satd_valid,
    output cand_tag_t             satd_tag,
    output logic      [SatdW-1:0] satd,
    output logic      [SatdW-1:0] pair_satd
);

  // Widths hold the largest magnitudes exactly: a residual is within 1,023,
  // and each 4-point transform adds two bits and each 8-point one three
  localparam int unsigned RowW = ResidW + 2;
  localparam int unsigned HorW = ResidW + 3;
  localparam int unsigned SmallW = ResidW + 4;
  localparam int unsigned CoefW = ResidW + 6;
  localparam int unsigned PartW = CoefW + 2;
  localparam int unsigned BlockW = PartW + 3;
  localparam int unsigned Groups = Lanes / 8;

  typedef logic signed [RowW-1:0] row_t;
  typedef logic signed [HorW-1:0] hor_t;
  typedef logic signed [SmallW-1:0] small_t;
  typedef logic signed [CoefW-1:0] coef_t;

  function automatic logic [3:0][SmallW-1:0] hadamard4(input logic [3:0][SmallW-1:0] x);
    small_t s0, s1, s2, s3;
    s0 = small_t'(x[0]) + small_t'(x[2]);
    s1 = small_t'(x[1]) + small_t'(x[3]);
    s2 = small_t'(x[0]) - small_t'(x[2]);
    s3 = small_t'(x[1]) - small_t'(x[3]);
    return {s2 - s3, s2 + s3, s0 - s1, s0 + s1};
  endfunction

  // Stage 1: horizontal transform
  logic h_valid;
  cand_tag_t h_tag;
  logic [Lanes-1:0][HorW-1:0] h_row;

  logic small_valid;
  cand_tag_t small_tag;
  logic [1:0][15:0][SmallW-1:0] small_coef;

  // 4x4 results leave two stages earlier than the others. They cannot
  // overtake, because a PU of another size starts only after the PU before
  // it has left the pipeline.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
      small_valid <= 1'b0;
    end else begin
      h_valid <= res_valid && res_tag.log2_size != 3'd2;
      small_valid <= res_valid && res_tag.log2_size == 3'd2;
    end
  end

  // The 8-point transform of a group is the sum and difference of the
  // 4-point transforms of its halves, which are also the rows of a 4x4 block
  always_ff @(posedge clk) begin
    if (res_valid) begin
      logic [Lanes/4-1:0][3:0][RowW-1:0] quarter;
      for (int h = 0; h < Lanes / 4; h++) begin
        logic [3:0][SmallW-1:0] wide;
        logic [3:0][SmallW-1:0] spectrum;
        for (int i = 0; i < 4; i++) wide[i] = SmallW'($signed(res[h*4+i]));
        spectrum = hadamard4(wide);
        for (int i = 0; i < 4; i++) quarter[h][i] = RowW'(spectrum[i]);
      end
      for (int g = 0; g < Groups; g++) begin
        for (int i = 0; i < 4; i++) begin
          h_row[g*8+i]   <= HorW'(hor_t'(row_t'(quarter[2*g][i])) + hor_t'(row_t'(quarter[2*g+1][i])));
          h_row[g*8+4+i] <= HorW'(hor_t'(row_t'(quarter[2*g][i])) - hor_t'(row_t'(quarter[2*g+1][i])));
        end
      end
      h_tag <= res_tag;

      // Both 4x4 blocks, rows of four lanes, in one stage
      for (int b = 0; b < 2; b++) begin
        for (int u = 0; u < 4; u++) begin
          logic [3:0][SmallW-1:0] column;
          logic [3:0][SmallW-1:0] vertical;
          for (int r = 0; r < 4; r++) column[r] = SmallW'(row_t'(quarter[b*4+r][u]));
          vertical = hadamard4(column);
          for (int k = 0; k < 4; k++) small_coef[b][k*4+u] <= vertical[k];
        end
      end
      small_tag <= res_tag;
    end
  end

  // Stage 2: vertical transform by accumulation over the strip. The rows of
  // a beat that fall into one 8x8 block are first combined by Hadamard
  // butterflies across the groups, two rows of a 16x16 block and four of an
  // 8x8, so every accumulator adds exactly one term per beat.
  logic strip_start;
  logic strip_end;
  logic strip_first;

  always_comb begin
    case (h_tag.log2_size)
      3'd5: begin
        strip_start = h_tag.beat[2:0] == 3'd0;
        strip_end   = h_tag.beat[2:0] == 3'd7;
        strip_first = h_tag.beat[4:3] == 2'd0;
      end
      3'd4: begin
        strip_start = h_tag.beat[1:0] == 2'd0;
        strip_end   = h_tag.beat[1:0] == 2'd3;
        strip_first = h_tag.beat[4:2] == 3'd0;
      end
      3'd3: begin
        strip_start = !h_tag.beat[0];
        strip_end   = h_tag.beat[0];
        strip_first = h_tag.beat[4:1] == 4'd0;
      end
      default: begin
        strip_start = 1'b1;
        strip_end   = 1'b1;
        strip_first = 1'b1;
      end
    endcase
  end

  typedef logic signed [CoefW-1:0] term_t;

  // Pair sums of a 16x16 beat (group q with q + 2) and the 4-point transform
  // of an 8x8 beat, per column u
  term_t [7:0][1:0][1:0] pair_sum;
  term_t [7:0][3:0] quad_sum;

  always_comb begin
    for (int u = 0; u < 8; u++) begin
      for (int q = 0; q < 2; q++) begin
        pair_sum[u][q][0] = term_t'(hor_t'(h_row[q*8+u])) + term_t'(hor_t'(h_row[(q+2)*8+u]));
        pair_sum[u][q][1] = term_t'(hor_t'(h_row[q*8+u])) - term_t'(hor_t'(h_row[(q+2)*8+u]));
      end
      for (int f = 0; f < 4; f++) begin
        if (f % 2 == 0) quad_sum[u][f] = pair_sum[u][0][f/2] + pair_sum[u][1][f/2];
        else quad_sum[u][f] = pair_sum[u][0][f/2] - pair_sum[u][1][f/2];
      end
    end
  end

  logic a_valid;
  cand_tag_t a_tag;
  logic a_first;
  coef_t [3:0][7:0][7:0] acc;

  always_ff @(posedge clk) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= h_valid && strip_end;
  end

  always_ff @(posedge clk) begin
    if (h_valid) begin
      for (int q = 0; q < 4; q++) begin
        for (int k = 0; k < 8; k++) begin
          for (int u = 0; u < 8; u++) begin
            coef_t sum;
            term_t term;
            logic  negate;
            term   = '0;
            negate = 1'b0;
            case (h_tag.log2_size)
              3'd5: begin
                term   = term_t'(hor_t'(h_row[q*8+u]));
                negate = ^(3'(k) & h_tag.beat[2:0]);
              end
              3'd4: begin
                if (q < 2) term = pair_sum[u][q][k%2];
                negate = ^(2'(k / 2) & h_tag.beat[1:0]);
              end
              default: begin
                if (q == 0) term = quad_sum[u][k%4];
                negate = (k / 4 == 1) && h_tag.beat[0];
              end
            endcase
            sum = strip_start ? '0 : acc[q][k][u];
            acc[q][k][u] <= negate ? sum - term : sum + term;
          end
        end
      end
      if (strip_end) begin
        a_tag   <= h_tag;
        a_first <= strip_first;
      end
    end
  end

  // Stage 3: absolute row sums per block, and the 4x4 results
  logic p_valid;
  cand_tag_t p_tag;
  logic p_first;
  logic [3:0][7:0][PartW-1:0] part;
  logic fast_valid;
  cand_tag_t fast_tag;
  logic [SatdW-1:0] fast_satd;
  logic [SatdW-1:0] fast_pair_satd;

  // |v| is ~v + 1 for a negative v, so each sum takes the inverted values
  // and the count of negative ones instead of one increment per value
  function automatic logic [CoefW-1:0] inverted(input coef_t value);
    return value ^ {CoefW{value[CoefW-1]}};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
      fast_valid <= 1'b0;
    end else begin
      p_valid <= a_valid;
      fast_valid <= small_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (small_valid) begin
      logic [1:0][PartW-1:0] small_sum;
      for (int b = 0; b < 2; b++) begin
        logic [4:0] negatives;
        small_sum[b] = '0;
        negatives = '0;
        for (int i = 0; i < 16; i++) begin
          small_sum[b] = small_sum[b] + PartW'(inverted(coef_t'(small_t'(small_coef[b][i]))));
          negatives = negatives + 5'(small_coef[b][i][SmallW-1]);
        end
        small_sum[b] = small_sum[b] + PartW'(negatives);
      end
      fast_satd <= SatdW'(small_sum[0] + PartW'(1)) >> 1;
      fast_pair_satd <= SatdW'(small_sum[1] + PartW'(1)) >> 1;
      fast_tag <= small_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      for (int q = 0; q < 4; q++) begin
        for (int k = 0; k < 8; k++) begin
          logic [PartW-1:0] sum;
          logic [3:0] negatives;
          sum = '0;
          negatives = '0;
          for (int u = 0; u < 8; u++) begin
            sum = sum + PartW'(inverted(acc[q][k][u]));
            negatives = negatives + 4'(acc[q][k][u][CoefW-1]);
          end
          part[q][k] <= sum + PartW'(negatives);
        end
      end
      p_tag   <= a_tag;
      p_first <= a_first;
    end
  end

  // Stage 4: block sums, rounding and the half-SATD checkerboard
  logic b_valid;
  cand_tag_t b_tag;
  logic b_first;
  logic [3:0][BlockW-1:0] block;

  always_ff @(posedge clk) begin
    if (!rst_n) b_valid <= 1'b0;
    else b_valid <= p_valid;
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      for (int q = 0; q < 4; q++) begin
        logic [BlockW-1:0] sum;
        sum = '0;
        for (int k = 0; k < 8; k++) sum = sum + BlockW'(part[q][k]);
        if (p_tag.half_satd && (1'(q) ^ p_tag.beat[3])) block[q] <= '0;
        else block[q] <= (sum + BlockW'(2)) >> 2;
      end
      b_tag   <= p_tag;
      b_first <= p_first;
    end
  end

  // Stage 5: candidate total
  logic slow_valid;
  cand_tag_t slow_tag;
  logic [SatdW-1:0] total;

  always_ff @(posedge clk) begin
    if (!rst_n) slow_valid <= 1'b0;
    else slow_valid <= b_valid && b_tag.beat_last;
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      total <= (b_first ? '0 : total) + ((SatdW'(block[0]) + SatdW'(block[1]))
                                         + (SatdW'(block[2]) + SatdW'(block[3])));
      slow_tag <= b_tag;
    end
  end

  assign satd_valid = slow_valid || fast_valid;
  assign satd_tag = fast_valid ? fast_tag : slow_tag;
  assign satd = fast_valid ? fast_satd : total;
  assign pair_satd = fast_pair_satd;

endmodule
