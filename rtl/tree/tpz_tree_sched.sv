// Job issue to the two RDO lanes and return of their results.
// Each component offers one job at a time, and a job leaves only when every
// in-CTU block its available references come from is marked final in the
// scoreboard. A passing job captures its reference windows, is arranged into
// scan order, substituted and then placed on the first free lane. Results are
// taken one per cycle and committed to the neighbour buffers and scoreboard.
module tpz_tree_sched
  import tpz_pkg::*;
#(
    localparam int unsigned NumComps = 3,
    localparam int unsigned WinSamples = 64,
    localparam int unsigned EdgeSamples = 32,
    localparam int unsigned EdgeUnits = 16,
    localparam int unsigned CuW = 4,
    localparam int unsigned InFlight = 8
) (
    input logic clk,
    input logic rst_n,

    // CTU context
    input logic       ctu_start,
    input logic       issue_enable,
    input tag_t       tag,
    input qp_t        qp,
    input logic       fs_half,
    input logic       bit_depth_10,
    input logic       left_ctu,
    input logic       above_ctu,
    input logic [5:0] luma_cols4,
    input logic [5:0] luma_rows4,
    input logic [5:0] chroma_cols4,
    input logic [5:0] chroma_rows4,

    // One request per component. Requests of a component must come in z-order,
    // because references are read from the shared buffers when a job leaves and
    // a later block of the same component would overwrite them.
    input  logic [NumComps-1:0]            req_valid,
    input  logic [NumComps-1:0][      3:0] req_x4,
    input  logic [NumComps-1:0][      3:0] req_y4,
    input  logic [NumComps-1:0][      2:0] req_log2,
    input  logic [NumComps-1:0][ModeW-1:0] req_mode,
    input  logic [NumComps-1:0][  CuW-1:0] req_cu,
    output logic [NumComps-1:0]            req_taken,

    // Neighbour windows of the three planes
    output logic [3:0] win_x4,
    output logic [3:0] win_y4,
    input logic [NumComps-1:0][WinSamples-1:0][SampleW-1:0] win_left,
    input logic [NumComps-1:0][WinSamples-1:0][SampleW-1:0] win_above,
    input logic [NumComps-1:0][SampleW-1:0] win_corner,

    tpz_job_if.source  job0,
    tpz_job_if.source  job1,
    tpz_result_if.sink result0,
    tpz_result_if.sink result1,

    // Committed result
    output logic                                 commit_valid,
    output logic                                 commit_lane,
    output comp_e                                commit_comp,
    output logic  [            3:0]              commit_x4,
    output logic  [            3:0]              commit_y4,
    output logic  [            2:0]              commit_log2,
    output logic  [        CuW-1:0]              commit_cu,
    output logic                                 commit_cbf,
    output logic  [       SseW-1:0]              commit_sse,
    output logic  [      RateW-1:0]              commit_rate,
    output logic  [EdgeSamples-1:0][SampleW-1:0] commit_bottom,
    output logic  [EdgeSamples-1:0][SampleW-1:0] commit_right
);

  typedef struct packed {
    logic [7:0] id;
    comp_e comp;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] log2;
    logic [CuW-1:0] cu;
  } flight_t;

  // Scoreboard of final 4x4 blocks per component, chroma in the low 8x8
  logic [NumComps-1:0][EdgeUnits-1:0][EdgeUnits-1:0] final_blk;

  // Request selection
  logic [1:0] rr_comp;
  logic [1:0] sel;
  logic sel_valid;

  always_comb begin
    sel = rr_comp;
    sel_valid = 1'b0;
    for (int k = NumComps - 1; k >= 0; k--) begin
      int cand;
      cand = int'(rr_comp) + k;
      if (cand >= NumComps) cand = cand - NumComps;
      if (req_valid[cand]) begin
        sel = 2'(cand);
        sel_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rr_comp <= '0;
    else if (sel_valid) rr_comp <= (sel == 2'd2) ? 2'd0 : sel + 2'd1;
  end

  assign win_x4 = req_x4[sel];
  assign win_y4 = req_y4[sel];

  // Availability of the reference units and the final check
  function automatic logic [7:0] zscan(input logic [3:0] col4, input logic [3:0] row4);
    return {row4[3], col4[3], row4[2], col4[2], row4[1], col4[1], row4[0], col4[0]};
  endfunction

  logic [EdgeUnits-1:0] left_av;
  logic [EdgeUnits-1:0] above_av;
  logic corner_av;
  logic gate;
  logic [EdgeUnits-1:0][EdgeUnits-1:0] sel_final;
  logic [EdgeUnits-1:0] left_final;
  logic [EdgeUnits-1:0] above_final;

  // Column left of the block and row above it, picked before the per-unit
  // selects so the scoreboard lookup stays two 16:1 levels deep
  always_comb begin
    logic [3:0] left_col;
    logic [3:0] above_row;
    sel_final = final_blk[sel];
    left_col = req_x4[sel] - 4'd1;
    above_row = req_y4[sel] - 4'd1;
    above_final = sel_final[above_row];
    for (int r = 0; r < EdgeUnits; r++) left_final[r] = sel_final[r][left_col];
  end

  always_comb begin
    logic chroma;
    int x4;
    int y4;
    int plane_units;
    int cols4;
    int rows4;
    logic [7:0] cur_z;
    logic waiting;

    chroma = sel != CompY;
    x4 = int'(req_x4[sel]);
    y4 = int'(req_y4[sel]);
    plane_units = chroma ? 8 : 16;
    cols4 = chroma ? int'(chroma_cols4) : int'(luma_cols4);
    rows4 = chroma ? int'(chroma_rows4) : int'(luma_rows4);
    cur_z = chroma ? zscan({req_x4[sel][2:0], 1'b0}, {req_y4[sel][2:0], 1'b0}) :
        zscan(req_x4[sel], req_y4[sel]);
    waiting = 1'b0;

    for (int u = 0; u < EdgeUnits; u++) begin
      int row;
      int col;
      logic [7:0] z;

      // Left column, below-left included
      row = y4 + u;
      z = chroma ? zscan(4'((x4 - 1) * 2), 4'(row * 2)) : zscan(4'(x4 - 1), 4'(row));
      left_av[u] = row < rows4 && row < plane_units && (x4 != 0 ? z < cur_z : left_ctu);
      if (left_av[u] && x4 != 0 && !left_final[4'(row)]) begin
        waiting = 1'b1;
      end

      // Above row, above-right included
      col = x4 + u;
      z = chroma ? zscan(4'(col * 2), 4'((y4 - 1) * 2)) : zscan(4'(col), 4'(y4 - 1));
      above_av[u] = col < cols4 && (y4 != 0 ? col < plane_units && z < cur_z : above_ctu);
      if (above_av[u] && y4 != 0 && !above_final[4'(col)]) begin
        waiting = 1'b1;
      end
    end

    corner_av = (x4 != 0 || left_ctu) && (y4 != 0 || above_ctu);
    if (x4 != 0 && y4 != 0 && !left_final[4'(y4-1)]) begin
      waiting = 1'b1;
    end
    gate = !waiting;
  end

  // Pipeline: windows, scan order, substitution into a lane register
  logic a_valid;
  logic b_valid;
  logic a_ready;
  logic b_ready;
  logic fire;
  logic place;
  logic place_lane;
  logic [NumLanes-1:0] lane_free;
  logic [NumLanes-1:0] job_ready;
  logic [NumLanes-1:0] fifo_full;
  logic [NumLanes-1:0] fifo_empty;

  comp_e a_comp;
  logic [3:0] a_x4;
  logic [3:0] a_y4;
  logic [2:0] a_log2;
  mode_t a_mode;
  logic [CuW-1:0] a_cu;
  logic [WinSamples-1:0][SampleW-1:0] a_left;
  logic [WinSamples-1:0][SampleW-1:0] a_above;
  sample_t a_corner;
  logic [EdgeUnits-1:0] a_left_av;
  logic [EdgeUnits-1:0] a_above_av;
  logic a_corner_av;

  comp_e b_comp;
  logic [3:0] b_x4;
  logic [3:0] b_y4;
  logic [2:0] b_log2;
  mode_t b_mode;
  logic [CuW-1:0] b_cu;
  logic [MaxRefs-1:0][SampleW-1:0] b_refs;
  logic [MaxRefs-1:0] b_avail;
  logic [MaxRefs-1:0][SampleW-1:0] subst_refs;

  assign place = b_valid && (lane_free != '0);
  // Prefer a lane that takes the job at once over one that is still busy
  assign place_lane = (lane_free[0] && job_ready[0]) ? 1'b0
      : (lane_free[1] && job_ready[1]) ? 1'b1 : !lane_free[0];
  assign b_ready = !b_valid || place;
  assign a_ready = !a_valid || b_ready;
  assign fire = issue_enable && sel_valid && gate && a_ready;

  always_comb begin
    req_taken = '0;
    req_taken[sel] = fire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (a_ready) a_valid <= fire;
      if (b_ready) b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      a_comp      <= comp_e'(sel);
      a_x4        <= req_x4[sel];
      a_y4        <= req_y4[sel];
      a_log2      <= req_log2[sel];
      a_mode      <= req_mode[sel];
      a_cu        <= req_cu[sel];
      a_left      <= win_left[sel];
      a_above     <= win_above[sel];
      a_corner    <= win_corner[sel];
      a_left_av   <= left_av;
      a_above_av  <= above_av;
      a_corner_av <= corner_av;
    end
  end

  // refs[0] is p(-1, 2N-1), refs[2N] the corner and refs[4N] p(2N-1, -1)
  always_ff @(posedge clk) begin
    if (a_valid && b_ready) begin
      b_comp <= a_comp;
      b_x4   <= a_x4;
      b_y4   <= a_y4;
      b_log2 <= a_log2;
      b_mode <= a_mode;
      b_cu   <= a_cu;
      for (int i = 0; i < MaxRefs; i++) begin
        int side;
        side = 2 << a_log2;
        if (i < side) begin
          b_refs[i]  <= a_left[side-1-i];
          b_avail[i] <= a_left_av[(side-1-i)>>2];
        end else if (i == side) begin
          b_refs[i]  <= a_corner;
          b_avail[i] <= a_corner_av;
        end else if (i <= 2 * side) begin
          b_refs[i]  <= a_above[i-side-1];
          b_avail[i] <= a_above_av[(i-side-1)>>2];
        end else begin
          b_refs[i]  <= '0;
          b_avail[i] <= 1'b0;
        end
      end
    end
  end

  tpz_ref_subst u_subst (
      .refs_in     (b_refs),
      .avail_in    (b_avail),
      .log2_size   (b_log2),
      .bit_depth_10(bit_depth_10),
      .refs_out    (subst_refs)
  );

  // Lane registers
  logic [NumLanes-1:0] job_valid;
  job_t job_q[NumLanes];
  logic [7:0] next_id;
  flight_t placed;

  assign job_ready[0] = job0.ready;
  assign job_ready[1] = job1.ready;
  assign job0.valid = job_valid[0];
  assign job0.job = job_q[0];
  assign job1.valid = job_valid[1];
  assign job1.job = job_q[1];

  always_comb begin
    for (int l = 0; l < NumLanes; l++) lane_free[l] = !job_valid[l] && !fifo_full[l];
  end

  always_comb begin
    placed.id   = next_id;
    placed.comp = b_comp;
    placed.x4   = b_x4;
    placed.y4   = b_y4;
    placed.log2 = b_log2;
    placed.cu   = b_cu;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
      next_id   <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (job_valid[l] && job_ready[l]) job_valid[l] <= 1'b0;
        if (place && int'(place_lane) == l) job_valid[l] <= 1'b1;
      end
      if (place) next_id <= next_id + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (place && int'(place_lane) == l) begin
        job_q[l].id        <= next_id;
        job_q[l].tag       <= tag;
        job_q[l].comp      <= b_comp;
        job_q[l].x4        <= b_x4;
        job_q[l].y4        <= b_y4;
        job_q[l].log2_size <= b_log2;
        job_q[l].mode      <= b_mode;
        job_q[l].qp        <= qp;
        job_q[l].fs_half   <= fs_half;
        job_q[l].write_fs  <= 1'b1;
        job_q[l].refs      <= subst_refs;
      end
    end
  end

  // Jobs in flight per lane, in issue order
  logic [NumLanes-1:0] res_valid;
  logic [NumLanes-1:0] res_take;
  flight_t flight_head[NumLanes];
  logic rr_lane;
  logic grant;

  assign res_valid[0] = result0.valid;
  assign res_valid[1] = result1.valid;

  for (genvar l = 0; l < NumLanes; l++) begin : g_flight
    tpz_fifo #(
        .Width($bits(flight_t)),
        .Depth(InFlight)
    ) u_flight (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (place && int'(place_lane) == l),
        .push_data(placed),
        .pop      (res_take[l]),
        .head     (flight_head[l]),
        .empty    (fifo_empty[l]),
        .full     (fifo_full[l])
    );
  end

  // One result per cycle, alternating when both lanes offer
  // A result is taken only when its ID is that of the oldest job on its lane,
  // so a lane that breaks issue order stalls here instead of corrupting a CTU.
  logic [NumLanes-1:0] res_match;
  logic [NumLanes-1:0] res_offer;

  assign res_match[0] = rst_n && !fifo_empty[0] && result0.result.id == flight_head[0].id;
  assign res_match[1] = rst_n && !fifo_empty[1] && result1.result.id == flight_head[1].id;
  assign res_offer = res_valid & res_match;
  assign grant = (res_offer[0] && res_offer[1]) ? rr_lane : res_offer[1];
  assign result0.ready = !grant && res_match[0];
  assign result1.ready = grant && res_match[1];
  assign res_take[0] = res_offer[0] && !grant;
  assign res_take[1] = res_offer[1] && grant;

  always_ff @(posedge clk) begin
    if (!rst_n) rr_lane <= 1'b0;
    else if (res_take != '0) rr_lane <= !grant;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) commit_valid <= 1'b0;
    else commit_valid <= res_take != '0;
  end

  always_ff @(posedge clk) begin
    if (res_take != '0) begin
      commit_lane   <= grant;
      commit_comp   <= flight_head[grant].comp;
      commit_x4     <= flight_head[grant].x4;
      commit_y4     <= flight_head[grant].y4;
      commit_log2   <= flight_head[grant].log2;
      commit_cu     <= flight_head[grant].cu;
      commit_cbf    <= grant ? result1.result.cbf : result0.result.cbf;
      commit_sse    <= grant ? result1.result.sse : result0.result.sse;
      commit_rate   <= grant ? result1.result.rate : result0.result.rate;
      commit_bottom <= grant ? result1.result.bottom : result0.result.bottom;
      commit_right  <= grant ? result1.result.right : result0.result.right;
    end
  end

  // Scoreboard
  always_ff @(posedge clk) begin
    if (!rst_n || ctu_start) begin
      final_blk <= '0;
    end else if (commit_valid) begin
      for (int row = 0; row < EdgeUnits; row++) begin
        for (int col = 0; col < EdgeUnits; col++) begin
          if (col >= int'(commit_x4) && col < int'(commit_x4) + (1 << (int'(commit_log2) - 2))
              && row >= int'(commit_y4) && row < int'(commit_y4) + (1 << (int'(commit_log2) - 2))) begin
            final_blk[commit_comp][row][col] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
