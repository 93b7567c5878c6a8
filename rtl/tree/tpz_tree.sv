// Encoder control of one CTU at a time: search, job issue, final store.
// The next CTU is taken as soon as the current one is running, and its
// descriptor goes to tpz_rdo at once, so the cache fill overlaps the current
// jobs. A CTU starts when its final store half is free. We then load the above
// line, walk the CU quadtree and evaluate every hypothesis on the two lanes.
// Once the last commit has landed and the edges are written back, the CTU
// goes to tpz_out with its half and statistics.
module tpz_tree
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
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
    tpz_commit_if.source   commit0,
    tpz_commit_if.source   commit1,
    tpz_fs_wr_if.store     fs_wr0,
    tpz_fs_wr_if.store     fs_wr1,
    tpz_fs_rd_if.store     fs_rd,
    tpz_done_ctu_if.source ctu_out
);

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StLoad,
    StRun,
    StDrain,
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
  logic [DepthW-1:0] depth_min_q;
  logic [DepthW-1:0] depth_max_q;
  logic tu_split_q;
  logic [GuardW-1:0] guard_split_q;
  logic [GuardW-1:0] guard_fallback_q;
  logic [LambdaRdoW+3:0] lambda_q;
  logic [NumCosts-1:0][CostW-1:0] cost_q;

  logic [5:0] luma_cols4;
  logic [5:0] luma_rows4;
  logic [5:0] chroma_cols4;
  logic [5:0] chroma_rows4;
  logic left_ctu;
  logic above_ctu;

  logic [1:0] half_busy;
  logic release_half;
  logic edge_busy;
  logic walk_done;
  logic walk_running;
  logic take;
  logic start;
  logic rdo_sent;
  logic lanes_idle;
  logic commits_idle;

  // CTU taken ahead of its start
  logic rdo_valid;
  logic pend_valid;
  ctu_desc_t pend_desc;
  logic pend_cand_half;
  logic pend_sent;

  assign take = rst_n && ctu_in.valid && !pend_valid && !rdo_valid;
  assign ctu_in.ready = take;
  assign start = state == StIdle && pend_valid && !half_busy[next_half] && !edge_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      walk_running <= 1'b0;
    end else begin
      case (state)
        StIdle:  if (start) state <= StSetup;
        StSetup: state <= StLoad;
        StLoad: begin
          if (!edge_busy && rdo_sent) begin
            state <= StRun;
            walk_running <= 1'b1;
          end
        end
        StRun: begin
          walk_running <= 1'b0;
          if (walk_done) state <= StDrain;
        end
        StDrain: if (lanes_idle && commits_idle) state <= StStore;
        StStore: if (!edge_busy && !ctu_out.valid) state <= StIdle;
        default: state <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (take) begin
      pend_valid <= 1'b1;
    end else if (start) begin
      pend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pend_desc      <= ctu_in.desc;
      pend_cand_half <= ctu_in.cand_half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_q      <= '0;
      cand_half_q <= 1'b0;
      cur_half    <= 1'b0;
      next_half   <= 1'b0;
    end else if (start) begin
      desc_q      <= pend_desc;
      cand_half_q <= pend_cand_half;
      cur_half    <= next_half;
      next_half   <= !next_half;
    end
  end

  // Settings are latched at the CTU start, the rate tables among them
  tag_t tag_in;
  logic bank_in;
  logic [LambdaRdoW-1:0] lambda_in;

  assign tag_in = pend_desc.tag;
  assign bank_in = cfg.ring[tag_in].bank;
  assign lambda_in = cfg.tables[bank_in].lambda_rdo[pend_desc.qp];

  always_ff @(posedge clk) begin
    if (start) begin
      width_q <= cfg.ring[tag_in].width[WidthW-1:2];
      height_q <= cfg.ring[tag_in].height[HeightW-1:2];
      bit_depth_10_q <= cfg.ring[tag_in].bit_depth_10;
      depth_min_q <= cfg.ring[tag_in].depth_min;
      depth_max_q <= cfg.ring[tag_in].depth_max;
      tu_split_q <= cfg.ring[tag_in].tu_split;
      guard_split_q <= cfg.ring[tag_in].guard_split;
      guard_fallback_q <= cfg.ring[tag_in].guard_fallback;
      lambda_q <= cfg.ring[tag_in].bit_depth_10 ? {lambda_in, 4'b0000} : {4'b0000, lambda_in};
      cost_q <= cfg.tables[bank_in].cost;
    end
  end

  // Picture edges seen from this CTU, in 4-sample units
  function automatic logic [5:0] clamp32(input logic [11:0] left);
    return (left > 12'd32) ? 6'd32 : left[5:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_cols4   <= '0;
      luma_rows4   <= '0;
      chroma_cols4 <= '0;
      chroma_rows4 <= '0;
      left_ctu     <= 1'b0;
      above_ctu    <= 1'b0;
    end else if (state == StSetup) begin
      luma_cols4   <= clamp32({1'b0, width_q[12:2]} - {2'b00, desc_q.ctu_x, 4'b0000});
      luma_rows4   <= clamp32({2'b00, height_q[11:2]} - {2'b00, desc_q.ctu_y, 4'b0000});
      chroma_cols4 <= clamp32({2'b00, width_q[12:3]} - {3'b000, desc_q.ctu_x, 3'b000});
      chroma_rows4 <= clamp32({3'b000, height_q[11:3]} - {3'b000, desc_q.ctu_y, 3'b000});
      left_ctu     <= desc_q.ctu_x != '0;
      above_ctu    <= desc_q.ctu_y != '0;
    end
  end

  // Descriptor to tpz_rdo as soon as the CTU is taken. The k-th start fills
  // cache half k mod 2, and the jobs of a CTU carry its half.
  logic pend_rdo_half;
  logic rdo_half;
  logic rdo_accept;

  assign rdo_ctu.valid = rdo_valid;
  assign rdo_ctu.desc = pend_desc;
  assign rdo_accept = rdo_valid && rdo_ctu.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdo_valid     <= 1'b0;
      pend_sent     <= 1'b0;
      pend_rdo_half <= 1'b1;
    end else if (take) begin
      rdo_valid     <= 1'b1;
      pend_sent     <= 1'b0;
      pend_rdo_half <= !pend_rdo_half;
    end else if (rdo_accept) begin
      rdo_valid <= 1'b0;
      pend_sent <= 1'b1;
    end
  end

  // The pending descriptor may still be on its way to tpz_rdo when its CTU starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdo_sent <= 1'b0;
      rdo_half <= 1'b0;
    end else if (start) begin
      rdo_sent <= pend_sent || rdo_accept;
      rdo_half <= pend_rdo_half;
    end else if (rdo_accept && !pend_valid) begin
      rdo_sent <= 1'b1;
    end
  end

  // Walk
  logic eval_start;
  logic eval_ready;
  logic fin_busy;
  logic [3:0] eval_x4;
  logic [3:0] eval_y4;
  logic [2:0] eval_log2;
  logic eval_2n;
  logic eval_nxn;
  logic eval_tu;
  logic eval_fallback;
  cand_t eval_cand;
  cand_t [3:0] eval_cand_nxn;
  logic eval_done;
  logic [DistW-1:0] hyp_dist;
  logic [CostSumW-1:0] hyp_rate;
  logic fin_start;
  logic [DlAddrW-1:0] fin_dl_addr;
  logic [2:0] fin_split_count;
  logic [3:0] fin_split_bits;
  logic fin_done;
  logic [DlAddrW-1:0] fin_dl_next;
  logic [DlAddrW-1:0] dl_count;
  logic [DistW-1:0] ctu_dist;
  logic [CostSumW-1:0] ctu_rate;
  logic [NominalW-1:0] nominal;
  logic split_hit;
  logic fallback_hit;

  tpz_tree_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (walk_running),
      .luma_cols4     (luma_cols4),
      .luma_rows4     (luma_rows4),
      .cand_half      (cand_half_q),
      .depth_min      (depth_min_q),
      .depth_max      (depth_max_q),
      .tu_split       (tu_split_q),
      .guard_split    (guard_split_q),
      .guard_fallback (guard_fallback_q),
      .lambda         (lambda_q),
      .split_cost0    (cost_q[CostSplitCu0]),
      .split_cost1    (cost_q[CostSplitCu1]),
      .cand_rd        (cand_rd),
      .eval_start     (eval_start),
      .eval_ready     (eval_ready),
      .eval_x4        (eval_x4),
      .eval_y4        (eval_y4),
      .eval_log2      (eval_log2),
      .eval_2n        (eval_2n),
      .eval_nxn       (eval_nxn),
      .eval_tu        (eval_tu),
      .eval_fallback  (eval_fallback),
      .eval_cand      (eval_cand),
      .eval_cand_nxn  (eval_cand_nxn),
      .eval_done      (eval_done),
      .hyp_dist       (hyp_dist),
      .hyp_rate       (hyp_rate),
      .fin_start      (fin_start),
      .fin_busy       (fin_busy),
      .fin_dl_addr    (fin_dl_addr),
      .fin_split_count(fin_split_count),
      .fin_split_bits (fin_split_bits),
      .fin_done       (fin_done),
      .fin_dl_next    (fin_dl_next),
      .done           (walk_done),
      .dl_count       (dl_count),
      .ctu_dist       (ctu_dist),
      .ctu_rate       (ctu_rate),
      .nominal        (nominal),
      .split_hit      (split_hit),
      .fallback_hit   (fallback_hit)
  );

  // Hypothesis evaluation
  logic req_valid;
  req_t req;
  logic req_ready;
  logic done_valid;
  done_t done;
  logic loop_edge_valid;
  logic loop_edge_lane;
  logic [LoopSlotW-1:0] loop_edge_slot;
  logic [MapW-1:0] loop_edge_map;
  comp_e loop_edge_comp;
  logic [3:0] loop_edge_x4;
  logic [3:0] loop_edge_y4;
  logic loop_edge_ready;
  logic copy_valid;
  logic [MapW-1:0] copy_from;
  logic [MapW-1:0] copy_to;
  comp_e copy_comp;
  logic [3:0] copy_x4;
  logic [3:0] copy_y4;
  logic [2:0] copy_log2;
  logic [3:0] pu_x4;
  logic [3:0] pu_y4;
  mode_t left_mode;
  mode_t above_mode;
  logic fill_valid;
  logic [3:0] fill_x4;
  logic [3:0] fill_y4;
  logic [2:0] fill_log2;
  logic [3:0][ModeW-1:0] fill_mode;
  logic commit_req_valid;
  logic commit_req_lane;
  commit_t commit_req;
  logic commit_req_ready;
  logic dl_wr_en;
  logic [DlAddrW-1:0] dl_wr_addr;
  dl_entry_t dl_wr_data;

  tpz_tree_eval u_eval (
      .clk             (clk),
      .rst_n           (rst_n),
      .lambda          (lambda_q),
      .cost            (cost_q),
      .fs_half         (cur_half),
      .start           (eval_start),
      .ready           (eval_ready),
      .cu_x4           (eval_x4),
      .cu_y4           (eval_y4),
      .cu_log2         (eval_log2),
      .has_2n          (eval_2n),
      .has_nxn         (eval_nxn),
      .tu_split        (eval_tu),
      .fallback        (eval_fallback),
      .cand            (eval_cand),
      .cand_nxn        (eval_cand_nxn),
      .eval_done       (eval_done),
      .hyp_dist        (hyp_dist),
      .hyp_rate        (hyp_rate),
      .fin_start       (fin_start),
      .fin_dl_addr     (fin_dl_addr),
      .fin_split_count (fin_split_count),
      .fin_split_bits  (fin_split_bits),
      .fin_busy        (fin_busy),
      .fin_done        (fin_done),
      .fin_dl_next     (fin_dl_next),
      .req_valid       (req_valid),
      .req             (req),
      .req_ready       (req_ready),
      .done_valid      (done_valid),
      .done            (done),
      .loop_edge_valid (loop_edge_valid),
      .loop_edge_lane  (loop_edge_lane),
      .loop_edge_slot  (loop_edge_slot),
      .loop_edge_map   (loop_edge_map),
      .loop_edge_comp  (loop_edge_comp),
      .loop_edge_x4    (loop_edge_x4),
      .loop_edge_y4    (loop_edge_y4),
      .loop_edge_ready (loop_edge_ready),
      .copy_valid      (copy_valid),
      .copy_from       (copy_from),
      .copy_to         (copy_to),
      .copy_comp       (copy_comp),
      .copy_x4         (copy_x4),
      .copy_y4         (copy_y4),
      .copy_log2       (copy_log2),
      .pu_x4           (pu_x4),
      .pu_y4           (pu_y4),
      .left_mode       (left_mode),
      .above_mode      (above_mode),
      .fill_valid      (fill_valid),
      .fill_x4         (fill_x4),
      .fill_y4         (fill_y4),
      .fill_log2       (fill_log2),
      .fill_mode       (fill_mode),
      .commit_req_valid(commit_req_valid),
      .commit_req_lane (commit_req_lane),
      .commit_req      (commit_req),
      .commit_req_ready(commit_req_ready),
      .dl_wr_en        (dl_wr_en),
      .dl_wr_addr      (dl_wr_addr),
      .dl_wr_data      (dl_wr_data)
  );

  tpz_tree_modes u_modes (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctu_start (state == StSetup),
      .ctu_end   (state == StDrain && lanes_idle && commits_idle),
      .left_ctu  (desc_q.ctu_x != '0),
      .fill_valid(fill_valid),
      .fill_x4   (fill_x4),
      .fill_y4   (fill_y4),
      .fill_log2 (fill_log2),
      .fill_mode (fill_mode),
      .pu_x4     (pu_x4),
      .pu_y4     (pu_y4),
      .left_mode (left_mode),
      .above_mode(above_mode)
  );

  // Lanes and edges
  logic ref_valid;
  // The edge maps take only the position fields of a request
  /* verilator lint_off UNUSEDSIGNAL */
  req_t ref_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MaxRefs-1:0][SampleW-1:0] ref_samples;
  logic [MaxRefs-1:0] ref_avail;
  logic edge_valid;
  logic [MapW-1:0] edge_map;
  comp_e edge_comp;
  logic [3:0] edge_x4;
  logic [3:0] edge_y4;
  logic [2:0] edge_log2;
  logic [31:0][SampleW-1:0] edge_bottom;
  logic [31:0][SampleW-1:0] edge_right;

  tpz_tree_lanes u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .tag             (desc_q.tag),
      .qp              (desc_q.qp),
      .ctu_half        (rdo_half),
      .bit_depth_10    (bit_depth_10_q),
      .req_valid       (req_valid),
      .req             (req),
      .req_ready       (req_ready),
      .ref_valid       (ref_valid),
      .ref_req         (ref_req),
      .ref_samples     (ref_samples),
      .ref_avail       (ref_avail),
      .job0            (job0),
      .job1            (job1),
      .result0         (result0),
      .result1         (result1),
      .commit0         (commit0),
      .commit1         (commit1),
      .done_valid      (done_valid),
      .done            (done),
      .loop_edge_valid (loop_edge_valid),
      .loop_edge_lane  (loop_edge_lane),
      .loop_edge_slot  (loop_edge_slot),
      .loop_edge_map   (loop_edge_map),
      .loop_edge_comp  (loop_edge_comp),
      .loop_edge_x4    (loop_edge_x4),
      .loop_edge_y4    (loop_edge_y4),
      .loop_edge_ready (loop_edge_ready),
      .edge_valid      (edge_valid),
      .edge_map        (edge_map),
      .edge_comp       (edge_comp),
      .edge_x4         (edge_x4),
      .edge_y4         (edge_y4),
      .edge_log2       (edge_log2),
      .edge_bottom     (edge_bottom),
      .edge_right      (edge_right),
      .commit_req_valid(commit_req_valid),
      .commit_req_lane (commit_req_lane),
      .commit_req      (commit_req),
      .commit_req_ready(commit_req_ready),
      .idle            (lanes_idle),
      .commits_idle    (commits_idle)
  );

  tpz_tree_edge u_edge (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_start_in (state == StSetup),
      .store_start_in(state == StDrain && lanes_idle && commits_idle),
      .busy          (edge_busy),
      .ctu_x         (desc_q.ctu_x),
      .left_ctu      (left_ctu),
      .above_ctu     (above_ctu),
      .luma_cols4    (luma_cols4),
      .luma_rows4    (luma_rows4),
      .chroma_cols4  (chroma_cols4),
      .chroma_rows4  (chroma_rows4),
      .ref_valid     (ref_valid),
      .ref_comp      (ref_req.comp),
      .ref_x4        (ref_req.x4),
      .ref_y4        (ref_req.y4),
      .ref_log2      (ref_req.log2),
      .ref_src       (ref_req.src),
      .ref_cu_x4     (ref_req.cu_x4),
      .ref_cu_y4     (ref_req.cu_y4),
      .ref_cu_log2   (ref_req.cu_log2),
      .ref_trial     (ref_req.trial),
      .ref_trial_src (ref_req.trial_src),
      .ref_trial_x4  (ref_req.trial_x4),
      .ref_trial_y4  (ref_req.trial_y4),
      .ref_trial_log2(ref_req.trial_log2),
      .ref_samples   (ref_samples),
      .ref_avail     (ref_avail),
      .edge_valid_in (edge_valid),
      .edge_map_in   (edge_map),
      .edge_comp_in  (edge_comp),
      .edge_x4_in    (edge_x4),
      .edge_y4_in    (edge_y4),
      .edge_log2_in  (edge_log2),
      .edge_bottom_in(edge_bottom),
      .edge_right_in (edge_right),
      .copy_valid_in (copy_valid),
      .copy_from_in  (copy_from),
      .copy_to_in    (copy_to),
      .copy_comp_in  (copy_comp),
      .copy_x4_in    (copy_x4),
      .copy_y4_in    (copy_y4),
      .copy_log2_in  (copy_log2)
  );

  // Final store and decision list
  tpz_tree_fs u_fs (
      .clk       (clk),
      .rst_n     (rst_n),
      .fs_wr0    (fs_wr0),
      .fs_wr1    (fs_wr1),
      .fs_rd     (fs_rd),
      .dl_wr_en  (dl_wr_en),
      .dl_wr_half(cur_half),
      .dl_wr_addr(dl_wr_addr),
      .dl_wr_data(dl_wr_data)
  );

  // Half ownership
  // tpz_out frees halves in the order it took them, and the halves alternate,
  // so the released half toggles and the read select at release is not used.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_busy    <= '0;
      release_half <= 1'b0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (start && next_half == (h != 0)) half_busy[h] <= 1'b1;
        else if (fs_rd.release_valid && release_half == (h != 0)) half_busy[h] <= 1'b0;
      end
      if (fs_rd.release_valid) release_half <= !release_half;
    end
  end

  // Handover to tpz_out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctu_out.valid <= 1'b0;
      ctu_out.info  <= '0;
    end else if (state == StStore && !edge_busy && !ctu_out.valid) begin
      ctu_out.valid                   <= 1'b1;
      ctu_out.info.desc               <= desc_q;
      ctu_out.info.fs_half            <= cur_half;
      ctu_out.info.dl_count           <= dl_count;
      ctu_out.info.distortion         <= CtuDistW'(ctu_dist);
      ctu_out.info.rate               <= RateW'(ctu_rate);
      ctu_out.info.nominal            <= nominal;
      ctu_out.info.guard_split_hit    <= split_hit;
      ctu_out.info.guard_fallback_hit <= fallback_hit;
    end else if (ctu_out.valid && ctu_out.ready) begin
      ctu_out.valid <= 1'b0;
    end
  end

endmodule
