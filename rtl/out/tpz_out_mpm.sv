// Most probable mode coding of the luma PUs of one CU record.
// We keep the luma mode of the last coded 4x4 block in every column (above row) and every
// row (left column) of the CTU, which in z-scan order are exactly the above and left
// neighbours of the next PU. The left column carries over from the CTU to the left, and
// the above row restarts at DC for every CTU because the CTU row above never counts.
module tpz_out_mpm
  import tpz_pkg::*;
#(
    localparam int unsigned PuCodeW = 6,
    localparam int unsigned Grid = CtuSize / 4
) (
    input logic clk,
    input logic rst_n,

    input logic ctu_start,
    input logic left_avail,

    input  logic                    cu_issue,
    input  logic [3:0]              x4,
    input  logic [3:0]              y4,
    input  logic [2:0]              log2_size,
    input  logic                    part_nxn,
    input  logic [3:0][  ModeW-1:0] luma_mode,
    output logic [3:0][PuCodeW-1:0] pu_code
);

  mode_t above_row[Grid];
  mode_t left_col[Grid];

  logic [3:0] span_mask;
  mode_t [3:0] left_cand;
  mode_t [3:0] above_cand;

  mode_t [3:0] left_q;
  mode_t [3:0] above_q;
  mode_t [3:0] mode_q;
  logic nxn_q;

  function automatic logic [PuCodeW-1:0] code_mode(input mode_t mode,
                                                   input logic [2:0][ModeW-1:0] mpm);
    logic [1:0] below;
    if (mode == mpm[0]) return {1'b1, 5'd0};
    if (mode == mpm[1]) return {1'b1, 5'd1};
    if (mode == mpm[2]) return {1'b1, 5'd2};
    below = 2'(mpm[0] < mode) + 2'(mpm[1] < mode) + 2'(mpm[2] < mode);
    return {1'b0, 5'(mode - ModeW'(below))};
  endfunction

  // Neighbour candidates
  always_comb begin
    left_cand[0]  = left_col[y4];
    above_cand[0] = above_row[x4];
    left_cand[1]  = luma_mode[0];
    above_cand[1] = above_row[x4|4'd1];
    left_cand[2]  = left_col[y4|4'd1];
    above_cand[2] = luma_mode[0];
    left_cand[3]  = luma_mode[2];
    above_cand[3] = luma_mode[1];
  end

  always_comb begin
    case (log2_size)
      3'd3: span_mask = 4'b1110;
      3'd4: span_mask = 4'b1100;
      3'd5: span_mask = 4'b1000;
      default: span_mask = 4'b0000;
    endcase
  end

  // Neighbour mode update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < Grid; i++) begin
        above_row[i] <= ModeDc;
        left_col[i]  <= ModeDc;
      end
    end else if (ctu_start) begin
      for (int unsigned i = 0; i < Grid; i++) begin
        above_row[i] <= ModeDc;
        if (!left_avail) left_col[i] <= ModeDc;
      end
    end else if (cu_issue) begin
      if (part_nxn) begin
        above_row[x4]      <= luma_mode[2];
        above_row[x4|4'd1] <= luma_mode[3];
        left_col[y4]       <= luma_mode[1];
        left_col[y4|4'd1]  <= luma_mode[3];
      end else begin
        for (int unsigned i = 0; i < Grid; i++) begin
          if (((4'(i) ^ x4) & span_mask) == '0) above_row[i] <= luma_mode[0];
          if (((4'(i) ^ y4) & span_mask) == '0) left_col[i] <= luma_mode[0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cu_issue) begin
      left_q  <= left_cand;
      above_q <= above_cand;
      mode_q  <= luma_mode;
      nxn_q   <= part_nxn;
    end
  end

  // PU codes, one cycle after the issue
  always_comb begin
    for (int pu = 0; pu < 4; pu++) begin
      pu_code[pu] = code_mode(mode_q[pu], mpm_list(left_q[pu], above_q[pu]));
      if (pu != 0 && !nxn_q) pu_code[pu] = '0;
    end
  end

endmodule
