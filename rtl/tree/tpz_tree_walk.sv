// Z-order walk over the CUs of one CTU and their decisions.
// The walk reads the candidate entry of every CU inside the picture, decides
// its luma mode, costs the CU syntax against the true MPMs and offers the luma
// job. A CU's chroma jobs are offered in z-order once its luma is decided, and
// the decision list is written in coding order as each CU's results complete.
module tpz_tree_walk
  import tpz_pkg::*;
#(
    localparam int unsigned NumCus = 16,
    localparam int unsigned CuW = 4,
    localparam int unsigned PtrW = CuW + 1,
    localparam int unsigned HdrCostW = 12,
    localparam logic [PuIdxW-1:0] PuBase = PuIdxW'(5)
) (
    input logic clk,
    input logic rst_n,

    input logic                           start,
    input logic [         2:0]            cols16,
    input logic [         2:0]            rows16,
    input logic                           left_ctu,
    input logic                           cand_half,
    // Only the CU syntax costs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NumCosts-1:0][CostW-1:0] cost,
    /* verilator lint_on UNUSEDSIGNAL */

    tpz_cand_rd_if.reader cand_rd,

    // Luma job offer
    output logic            luma_valid,
    output logic  [CuW-1:0] luma_cu,
    output mode_t           luma_mode,
    input  logic            luma_taken,

    // Chroma job offers, Cb then Cr
    output logic [1:0]            chroma_valid,
    output logic [1:0][  CuW-1:0] chroma_cu,
    output logic [1:0][ModeW-1:0] chroma_mode,
    input  logic [1:0]            chroma_taken,

    // Results
    input logic            commit_valid,
    input comp_e           commit_comp,
    input logic  [CuW-1:0] commit_cu,
    input logic            commit_cbf,

    // CU syntax cost
    output logic                hdr_valid,
    output logic [HdrCostW-1:0] hdr_cost,

    // Decision list
    output logic                    dl_wr_en,
    output logic      [DlAddrW-1:0] dl_wr_addr,
    output dl_entry_t               dl_wr_data,
    output logic      [DlAddrW-1:0] dl_count,
    output logic                    done
);

  // Row and column of a 16x16 CU from its z-scan index
  function automatic logic [3:0] cu_pos(input logic [CuW-1:0] cu);
    return {cu[3], cu[1], cu[2], cu[0]};
  endfunction

  logic running;
  logic [PtrW-1:0] walk_ptr;
  logic read_pending;
  logic [CuW-1:0] read_cu;
  logic released;
  logic [1:0][PtrW-1:0] chroma_ptr;
  logic [PtrW-1:0] dl_ptr;
  logic dl_phase;

  mode_t cu_mode[NumCus];
  logic [NumCus-1:0] luma_done;
  logic [NumCus-1:0] cb_done;
  logic [NumCus-1:0] cr_done;
  logic [NumCus-1:0] cbf_luma;
  logic [NumCus-1:0] cbf_cb;
  logic [NumCus-1:0] cbf_cr;

  // Luma modes along the left and top edges, in 4-sample units
  mode_t mode_left[16];
  mode_t mode_above[16];

  function automatic logic coded(input logic [CuW-1:0] cu, input logic [2:0] cols,
                                 input logic [2:0] rows);
    logic [3:0] pos;
    pos = cu_pos(cu);
    return {1'b0, pos[1:0]} < cols && {1'b0, pos[3:2]} < rows;
  endfunction

  // Candidate reads
  logic read_now;

  assign read_now = running && !walk_ptr[CuW] && coded(
      walk_ptr[CuW-1:0], cols16, rows16
  ) && !read_pending && !luma_valid;

  assign cand_rd.en = read_now;
  assign cand_rd.half = cand_half;
  assign cand_rd.pu = PuBase + PuIdxW'(walk_ptr[CuW-1:0]);
  assign cand_rd.release_valid = running && walk_ptr[CuW] && !read_pending && !released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running      <= 1'b0;
      walk_ptr     <= '0;
      read_pending <= 1'b0;
      read_cu      <= '0;
      released     <= 1'b0;
    end else if (start) begin
      running      <= 1'b1;
      walk_ptr     <= '0;
      read_pending <= 1'b0;
      released     <= 1'b0;
    end else begin
      read_pending <= read_now;
      if (read_now) read_cu <= walk_ptr[CuW-1:0];
      if (running && !walk_ptr[CuW] && (read_now || !coded(
              walk_ptr[CuW-1:0], cols16, rows16
          ))) begin
        walk_ptr <= walk_ptr + 1'b1;
      end
      if (cand_rd.release_valid) released <= 1'b1;
      if (done) running <= 1'b0;
    end
  end

  // Luma decision and CU syntax cost
  // The first candidate is the decision, so the count is not needed yet
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t cand;
  /* verilator lint_on UNUSEDSIGNAL */
  mode_t decided;
  logic [3:0] read_pos;
  mode_t left_mode;
  mode_t above_mode;
  logic [2:0][ModeW-1:0] mpm;
  logic [HdrCostW-1:0] split_cost;
  logic [HdrCostW-1:0] mode_cost;
  logic [2:0] split_count;
  logic [1:0] split_ones;

  // The split flags coded before a 16x16 CU are the CTU flag before the first
  // CU, a quadrant flag before the first CU of a quadrant, each only when the
  // block lies wholly inside the picture, and the CU's own zero.
  function automatic logic [2:0] split_flags(input logic [CuW-1:0] cu, input logic [2:0] cols,
                                             input logic [2:0] rows);
    logic ctu_flag;
    logic quad_flag;
    ctu_flag  = cu == '0 && cols == 3'd4 && rows == 3'd4;
    quad_flag = cu[1:0] == 2'b00 && {cu[2], 1'b0} + 2'd2 <= cols && {cu[3], 1'b0} + 2'd2 <= rows;
    return {1'b0, ctu_flag} + {1'b0, quad_flag} + 3'd1;
  endfunction

  assign cand = cand_rd.rdata;
  assign decided = cand.mode[0];
  assign read_pos = cu_pos(read_cu);
  assign left_mode = (read_pos[1:0] != 2'd0 || left_ctu) ? mode_left[{read_pos[3:2], 2'b00}] : ModeDc;
  assign above_mode = (read_pos[3:2] != 2'd0) ? mode_above[{read_pos[1:0], 2'b00}] : ModeDc;
  assign mpm = mpm_list(left_mode, above_mode);

  always_comb begin
    split_count = split_flags(read_cu, cols16, rows16);
    split_ones = 2'(split_count - 3'd1);
    split_cost = HdrCostW'(cost[CostSplitCu0])
        + (split_ones[0] ? HdrCostW'(cost[CostSplitCu1]) : '0)
        + (split_ones[1] ? HdrCostW'({cost[CostSplitCu1], 1'b0}) : '0);
    if (decided == mpm[0])
      mode_cost = HdrCostW'(cost[CostPrevFlag1]) + HdrCostW'(cost[CostMpmIdx0]);
    else if (decided == mpm[1])
      mode_cost = HdrCostW'(cost[CostPrevFlag1]) + HdrCostW'(cost[CostMpmIdx1]);
    else if (decided == mpm[2])
      mode_cost = HdrCostW'(cost[CostPrevFlag1]) + HdrCostW'(cost[CostMpmIdx2]);
    else mode_cost = HdrCostW'(cost[CostPrevFlag0]) + HdrCostW'(cost[CostRemMode]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_valid <= 1'b0;
      hdr_valid  <= 1'b0;
    end else begin
      hdr_valid <= read_pending;
      if (read_pending) luma_valid <= 1'b1;
      else if (luma_taken) luma_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      luma_cu <= read_cu;
      luma_mode <= decided;
      cu_mode[read_cu] <= decided;
      hdr_cost <= split_cost + mode_cost + HdrCostW'(cost[CostChromaDm]) + HdrCostW'(cost[CostSplitTu0]);
      for (int k = 0; k < 4; k++) begin
        mode_left[{read_pos[3:2], 2'(k)}]  <= decided;
        mode_above[{read_pos[1:0], 2'(k)}] <= decided;
      end
    end
  end

  // Chroma offers follow the luma decisions in z-order
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      chroma_cu[c] = chroma_ptr[c][CuW-1:0];
      chroma_mode[c] = cu_mode[chroma_ptr[c][CuW-1:0]];
      chroma_valid[c] = running && !chroma_ptr[c][CuW] &&
          coded(chroma_ptr[c][CuW-1:0], cols16, rows16) && luma_done[chroma_ptr[c][CuW-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      chroma_ptr <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (running && !chroma_ptr[c][CuW] && (chroma_taken[c] || !coded(
                chroma_ptr[c][CuW-1:0], cols16, rows16
            ))) begin
          chroma_ptr[c] <= chroma_ptr[c] + 1'b1;
        end
      end
    end
  end

  // Results per CU
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      luma_done <= '0;
      cb_done   <= '0;
      cr_done   <= '0;
    end else if (commit_valid) begin
      case (commit_comp)
        CompY:   luma_done[commit_cu] <= 1'b1;
        CompCb:  cb_done[commit_cu] <= 1'b1;
        CompCr:  cr_done[commit_cu] <= 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      case (commit_comp)
        CompY:   cbf_luma[commit_cu] <= commit_cbf;
        CompCb:  cbf_cb[commit_cu] <= commit_cbf;
        CompCr:  cbf_cr[commit_cu] <= commit_cbf;
        default: ;
      endcase
    end
  end

  // Decision list: a CU entry, then its transform tree
  logic [CuW-1:0] dl_cu;
  logic [3:0] dl_pos;
  logic dl_ready;

  assign dl_cu = dl_ptr[CuW-1:0];
  assign dl_pos = cu_pos(dl_cu);
  assign dl_ready = luma_done[dl_cu] && cb_done[dl_cu] && cr_done[dl_cu];
  assign dl_wr_en = running && !dl_ptr[CuW] && coded(dl_ptr[CuW-1:0], cols16, rows16) && dl_ready;
  assign dl_wr_addr = dl_count;
  assign done = running && dl_ptr[CuW] && walk_ptr[CuW] && !read_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      dl_ptr   <= '0;
      dl_phase <= 1'b0;
      dl_count <= '0;
    end else if (running && !dl_ptr[CuW]) begin
      if (!coded(dl_ptr[CuW-1:0], cols16, rows16)) begin
        dl_ptr <= dl_ptr + 1'b1;
      end else if (dl_wr_en) begin
        dl_count <= dl_count + 1'b1;
        dl_phase <= !dl_phase;
        if (dl_phase) dl_ptr <= dl_ptr + 1'b1;
      end
    end
  end

  always_comb begin
    logic [2:0] count;
    count = split_flags(dl_cu, cols16, rows16);
    dl_wr_data = '0;
    dl_wr_data.x4 = {dl_pos[1:0], 2'b00};
    dl_wr_data.y4 = {dl_pos[3:2], 2'b00};
    dl_wr_data.log2_size = 3'd4;
    if (!dl_phase) begin
      dl_wr_data.kind = DlCu;
      dl_wr_data.split_count = count;
      dl_wr_data.split_bits = 4'((5'd1 << (count - 3'd1)) - 5'd1);
      dl_wr_data.luma_mode[0] = cu_mode[dl_cu];
      dl_wr_data.chroma_idx = 3'd4;
    end else begin
      dl_wr_data.kind = DlTt;
      dl_wr_data.split_tu_coded = 1'b1;
      dl_wr_data.cbf_cb_coded = 1'b1;
      dl_wr_data.cbf_cb = cbf_cb[dl_cu];
      dl_wr_data.cbf_cr_coded = 1'b1;
      dl_wr_data.cbf_cr = cbf_cr[dl_cu];
      dl_wr_data.cbf_luma_coded = 1'b1;
      dl_wr_data.cbf_luma = cbf_luma[dl_cu];
      dl_wr_data.chroma_here = 1'b1;
    end
  end

endmodule
