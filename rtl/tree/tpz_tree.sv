// Encoder control of one CTU at a time: walk, job issue, neighbours, final store.
// A CTU is taken when its final store half is free. We send its descriptor to
// tpz_rdo, copy the above lines in, walk the CUs in z-order and issue their
// jobs to both lanes. Once every result is in and the above lines are written
// back, the CTU goes to tpz_out with its half, list length, distortion and rate.
module tpz_tree
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tpz_cfg_if.unit        cfg,
    tpz_ctu_if.sink        ctu_in,
    tpz_cand_rd_if.reader  cand_rd,
    tpz_desc_if.source     rdo_ctu,
    tpz_job_if.source      job0,
    tpz_job_if.source      job1,
    tpz_result_if.sink     result0,
    tpz_result_if.sink     result1,
    tpz_fs_wr_if.store     fs_wr0,
    tpz_fs_wr_if.store     fs_wr1,
    tpz_fs_rd_if.store     fs_rd,
    tpz_done_ctu_if.source ctu_out
);

  localparam int unsigned NumComps = 3;
  localparam int unsigned WinSamples = 64;
  localparam int unsigned EdgeSamples = 32;
  localparam int unsigned CuW = 4;
  localparam int unsigned HdrCostW = 12;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StLoad,
    StRun,
    StStore
  } state_e;

  state_e state;

  // CTU context
  ctu_desc_t desc_q;
  logic cand_half_q;
  logic cur_half;
  logic next_half;
  logic [WidthW-1:2] width_q;
  logic [HeightW-1:2] height_q;
  logic bit_depth_10_q;
  logic bank_q;

  logic [2:0] cols16;
  logic [2:0] rows16;
  logic [5:0] luma_cols4;
  logic [5:0] luma_rows4;
  logic [5:0] chroma_cols4;
  logic [5:0] chroma_rows4;
  logic left_ctu;
  logic above_ctu;

  // Half ownership
  logic [1:0] half_busy;
  logic release_half;

  logic planes_busy;
  logic walk_done;
  logic take;
  logic rdo_sent;
  logic ctu_start;
  logic run_start;
  logic load_start;
  logic store_start;

  assign take = rst_n && state == StIdle && ctu_in.valid && !half_busy[next_half] && !planes_busy;
  assign ctu_in.ready = take;
  assign ctu_start = take;
  assign load_start = state == StSetup;
  assign run_start = state == StLoad && !planes_busy;
  assign store_start = state == StRun && walk_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
    end else begin
      case (state)
        StIdle:  if (take) state <= StSetup;
        StSetup: state <= StLoad;
        StLoad:  if (!planes_busy) state <= StRun;
        StRun:   if (walk_done) state <= StStore;
        StStore: if (!planes_busy && !ctu_out.valid) state <= StIdle;
        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_q         <= '0;
      cand_half_q    <= 1'b0;
      cur_half       <= 1'b0;
      next_half      <= 1'b0;
      width_q        <= '0;
      height_q       <= '0;
      bit_depth_10_q <= 1'b0;
      bank_q         <= 1'b0;
    end else if (take) begin
      desc_q         <= ctu_in.desc;
      cand_half_q    <= ctu_in.cand_half;
      cur_half       <= next_half;
      next_half      <= !next_half;
      width_q        <= cfg.ring[ctu_in.desc.tag].width[WidthW-1:2];
      height_q       <= cfg.ring[ctu_in.desc.tag].height[HeightW-1:2];
      bit_depth_10_q <= cfg.ring[ctu_in.desc.tag].bit_depth_10;
      bank_q         <= cfg.ring[ctu_in.desc.tag].bank;
    end
  end

  // Picture edges seen from this CTU, in 16-sample and 4-sample units
  function automatic logic [5:0] clamp32(input logic [11:0] left);
    return (left > 12'd32) ? 6'd32 : left[5:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cols16       <= '0;
      rows16       <= '0;
      luma_cols4   <= '0;
      luma_rows4   <= '0;
      chroma_cols4 <= '0;
      chroma_rows4 <= '0;
      left_ctu     <= 1'b0;
      above_ctu    <= 1'b0;
    end else if (state == StSetup) begin
      logic [8:0] cols16_left;
      logic [8:0] rows16_left;
      cols16_left = width_q[12:4] - {1'b0, desc_q.ctu_x, 2'b00};
      rows16_left = {1'b0, height_q[11:4]} - {1'b0, desc_q.ctu_y, 2'b00};
      cols16       <= (cols16_left > 9'd4) ? 3'd4 : cols16_left[2:0];
      rows16       <= (rows16_left > 9'd4) ? 3'd4 : rows16_left[2:0];
      luma_cols4   <= clamp32({1'b0, width_q[12:2]} - {2'b00, desc_q.ctu_x, 4'b0000});
      luma_rows4   <= clamp32({2'b00, height_q[11:2]} - {2'b00, desc_q.ctu_y, 4'b0000});
      chroma_cols4 <= clamp32({2'b00, width_q[12:3]} - {3'b000, desc_q.ctu_x, 3'b000});
      chroma_rows4 <= clamp32({3'b000, height_q[11:3]} - {3'b000, desc_q.ctu_y, 3'b000});
      left_ctu     <= desc_q.ctu_x != '0;
      above_ctu    <= desc_q.ctu_y != '0;
    end
  end

  // Descriptor to tpz_rdo ahead of the jobs
  logic rdo_valid;

  assign rdo_ctu.valid = rdo_valid;
  assign rdo_ctu.desc  = desc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdo_valid <= 1'b0;
      rdo_sent  <= 1'b0;
    end else if (take) begin
      rdo_valid <= 1'b1;
      rdo_sent  <= 1'b0;
    end else if (rdo_valid && rdo_ctu.ready) begin
      rdo_valid <= 1'b0;
      rdo_sent  <= 1'b1;
    end
  end

  // Neighbour planes
  logic [3:0] win_x4;
  logic [3:0] win_y4;
  logic [NumComps-1:0][WinSamples-1:0][SampleW-1:0] win_left;
  logic [NumComps-1:0][WinSamples-1:0][SampleW-1:0] win_above;
  logic [NumComps-1:0][SampleW-1:0] win_corner;
  logic [NumComps-1:0] plane_busy;

  logic commit_valid;
  logic commit_lane;
  comp_e commit_comp;
  logic [3:0] commit_x4;
  logic [3:0] commit_y4;
  logic [2:0] commit_log2;
  logic [CuW-1:0] commit_cu;
  logic commit_cbf;
  logic [SseW-1:0] commit_sse;
  logic [RateW-1:0] commit_rate;
  logic [EdgeSamples-1:0][SampleW-1:0] commit_bottom;
  logic [EdgeSamples-1:0][SampleW-1:0] commit_right;

  assign planes_busy = plane_busy != '0;

  for (genvar c = 0; c < NumComps; c++) begin : g_plane
    tpz_tree_nbr #(
        .PlaneCtu (c == 0 ? CtuSize : CtuSize / 2),
        .LineWords(c == 0 ? MaxWidth / 16 : MaxWidth / 32)
    ) u_nbr (
        .clk        (clk),
        .rst_n      (rst_n),
        .load_start (load_start),
        .store_start(store_start),
        .ctu_x      (desc_q.ctu_x),
        .busy       (plane_busy[c]),
        .win_x4     (win_x4),
        .win_y4     (win_y4),
        .win_left   (win_left[c]),
        .win_above  (win_above[c]),
        .win_corner (win_corner[c]),
        .upd_valid  (commit_valid && commit_comp == comp_e'(c)),
        .upd_x4     (commit_x4),
        .upd_y4     (commit_y4),
        .upd_log2   (commit_log2),
        .upd_bottom (commit_bottom),
        .upd_right  (commit_right)
    );
  end

  // Walk
  logic luma_valid;
  logic [CuW-1:0] luma_cu;
  mode_t luma_mode;
  logic [1:0] chroma_valid;
  logic [1:0][CuW-1:0] chroma_cu;
  logic [1:0][ModeW-1:0] chroma_mode;
  logic [NumComps-1:0] req_taken;
  logic hdr_valid;
  logic [HdrCostW-1:0] hdr_cost;
  logic dl_wr_en;
  logic [DlAddrW-1:0] dl_wr_addr;
  dl_entry_t dl_wr_data;
  logic [DlAddrW-1:0] dl_count;

  tpz_tree_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (run_start),
      .cols16      (cols16),
      .rows16      (rows16),
      .left_ctu    (left_ctu),
      .cand_half   (cand_half_q),
      .cost        (cfg.tables[bank_q].cost),
      .cand_rd     (cand_rd),
      .luma_valid  (luma_valid),
      .luma_cu     (luma_cu),
      .luma_mode   (luma_mode),
      .luma_taken  (req_taken[CompY]),
      .chroma_valid(chroma_valid),
      .chroma_cu   (chroma_cu),
      .chroma_mode (chroma_mode),
      .chroma_taken(req_taken[2:1]),
      .commit_valid(commit_valid),
      .commit_comp (commit_comp),
      .commit_cu   (commit_cu),
      .commit_cbf  (commit_cbf),
      .hdr_valid   (hdr_valid),
      .hdr_cost    (hdr_cost),
      .dl_wr_en    (dl_wr_en),
      .dl_wr_addr  (dl_wr_addr),
      .dl_wr_data  (dl_wr_data),
      .dl_count    (dl_count),
      .done        (walk_done)
  );

  // Job requests of the three components
  logic [NumComps-1:0] req_valid;
  logic [NumComps-1:0][3:0] req_x4;
  logic [NumComps-1:0][3:0] req_y4;
  logic [NumComps-1:0][2:0] req_log2;
  logic [NumComps-1:0][ModeW-1:0] req_mode;
  logic [NumComps-1:0][CuW-1:0] req_cu;

  always_comb begin
    req_valid[CompY] = luma_valid;
    req_cu[CompY]    = luma_cu;
    req_mode[CompY]  = luma_mode;
    req_x4[CompY]    = {luma_cu[2], luma_cu[0], 2'b00};
    req_y4[CompY]    = {luma_cu[3], luma_cu[1], 2'b00};
    req_log2[CompY]  = 3'd4;
    for (int c = 1; c < NumComps; c++) begin
      req_valid[c] = chroma_valid[c-1];
      req_cu[c]    = chroma_cu[c-1];
      req_mode[c]  = chroma_mode[c-1];
      req_x4[c]    = {1'b0, chroma_cu[c-1][2], chroma_cu[c-1][0], 1'b0};
      req_y4[c]    = {1'b0, chroma_cu[c-1][3], chroma_cu[c-1][1], 1'b0};
      req_log2[c]  = 3'd3;
    end
  end

  tpz_tree_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctu_start    (ctu_start),
      .issue_enable (rdo_sent && state == StRun),
      .tag          (desc_q.tag),
      .qp           (desc_q.qp),
      .fs_half      (cur_half),
      .bit_depth_10 (bit_depth_10_q),
      .left_ctu     (left_ctu),
      .above_ctu    (above_ctu),
      .luma_cols4   (luma_cols4),
      .luma_rows4   (luma_rows4),
      .chroma_cols4 (chroma_cols4),
      .chroma_rows4 (chroma_rows4),
      .req_valid    (req_valid),
      .req_x4       (req_x4),
      .req_y4       (req_y4),
      .req_log2     (req_log2),
      .req_mode     (req_mode),
      .req_cu       (req_cu),
      .req_taken    (req_taken),
      .win_x4       (win_x4),
      .win_y4       (win_y4),
      .win_left     (win_left),
      .win_above    (win_above),
      .win_corner   (win_corner),
      .job0         (job0),
      .job1         (job1),
      .result0      (result0),
      .result1      (result1),
      .commit_valid (commit_valid),
      .commit_lane  (commit_lane),
      .commit_comp  (commit_comp),
      .commit_x4    (commit_x4),
      .commit_y4    (commit_y4),
      .commit_log2  (commit_log2),
      .commit_cu    (commit_cu),
      .commit_cbf   (commit_cbf),
      .commit_sse   (commit_sse),
      .commit_rate  (commit_rate),
      .commit_bottom(commit_bottom),
      .commit_right (commit_right)
  );

  // Final store
  tpz_tree_fs u_fs (
      .clk       (clk),
      .rst_n     (rst_n),
      .fs_wr0    (fs_wr0),
      .fs_wr1    (fs_wr1),
      .fs_rd     (fs_rd),
      .mark_valid(commit_valid),
      .mark_half (cur_half),
      .mark_lane (commit_lane),
      .mark_comp (commit_comp),
      .mark_x4   (commit_x4),
      .mark_y4   (commit_y4),
      .mark_log2 (commit_log2),
      .dl_wr_en  (dl_wr_en),
      .dl_wr_half(cur_half),
      .dl_wr_addr(dl_wr_addr),
      .dl_wr_data(dl_wr_data)
  );

  // CTU distortion and rate
  logic [CtuDistW-1:0] dist_acc;
  logic [RateW-1:0] rate_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      dist_acc <= '0;
      rate_acc <= '0;
    end else begin
      dist_acc <= dist_acc + (commit_valid ? CtuDistW'(commit_sse) : '0);
      rate_acc <= rate_acc + (commit_valid ? commit_rate : '0) + (hdr_valid ? RateW'(hdr_cost) : '0);
    end
  end

  // Handover to tpz_out
  // tpz_out frees halves in the order it took them, and the halves alternate,
  // so the released half toggles and the read select at release is not used.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_busy    <= '0;
      release_half <= 1'b0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (take && next_half == (h != 0)) half_busy[h] <= 1'b1;
        else if (fs_rd.release_valid && release_half == (h != 0)) half_busy[h] <= 1'b0;
      end
      if (fs_rd.release_valid) release_half <= !release_half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctu_out.valid <= 1'b0;
      ctu_out.info  <= '0;
    end else if (state == StStore && !planes_busy && !ctu_out.valid) begin
      ctu_out.valid           <= 1'b1;
      ctu_out.info.desc       <= desc_q;
      ctu_out.info.fs_half    <= cur_half;
      ctu_out.info.dl_count   <= dl_count;
      ctu_out.info.distortion <= dist_acc;
      ctu_out.info.rate       <= rate_acc;
    end else if (ctu_out.valid && ctu_out.ready) begin
      ctu_out.valid <= 1'b0;
    end
  end

endmodule
