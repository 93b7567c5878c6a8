// Unsplit hypotheses of one CU. The 2Nx2N luma runs in tpz_tree_luma, the NxN
// PUs in tpz_tree_nxn beside it and the chroma of both in tpz_tree_chroma.
// An 8x8 CU runs its chroma modes from its start, and each hypothesis picks
// its chroma mode once its own luma is decided. A larger CU starts its chroma
// with the luma where the blocks do not depend on the luma split. When the walk
// keeps the CU, tpz_tree_fin commits the winner and writes its list, and the
// next CU may start in the cycle the finalize starts and fills the mode map,
// while the copies, commits and list of the kept CU go on.
module tpz_tree_eval
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [LambdaRdoW+3:0]            lambda,
    input logic [  NumCosts-1:0][CostW-1:0] cost,
    input logic                             fs_half,

    // Evaluation of a CU
    input  logic                 start,
    output logic                 ready,
    input  logic  [         3:0] cu_x4,
    input  logic  [         3:0] cu_y4,
    input  logic  [         2:0] cu_log2,
    input  logic                 has_2n,
    input  logic                 has_nxn,
    input  logic                 tu_split,
    input  logic                 fallback,
    input  cand_t                cand,
    input  cand_t [         3:0] cand_nxn,
    output logic                 eval_done,
    output logic  [   DistW-1:0] hyp_dist,
    output logic  [CostSumW-1:0] hyp_rate,

    // Finalize of the evaluated CU
    input  logic               fin_start,
    input  logic [DlAddrW-1:0] fin_dl_addr,
    input  logic [        2:0] fin_split_count,
    input  logic [        3:0] fin_split_bits,
    output logic               fin_busy,
    output logic               fin_done,
    output logic [DlAddrW-1:0] fin_dl_next,

    // Jobs
    output logic  req_valid,
    output req_t  req,
    input  logic  req_ready,
    input  logic  done_valid,
    input  done_t done,

    // Map copies
    output logic                  loop_edge_valid,
    output logic                  loop_edge_lane,
    output logic  [LoopSlotW-1:0] loop_edge_slot,
    output logic  [     MapW-1:0] loop_edge_map,
    output comp_e                 loop_edge_comp,
    output logic  [          3:0] loop_edge_x4,
    output logic  [          3:0] loop_edge_y4,
    input  logic                  loop_edge_ready,

    output logic             copy_valid,
    output logic  [MapW-1:0] copy_from,
    output logic  [MapW-1:0] copy_to,
    output comp_e            copy_comp,
    output logic  [     3:0] copy_x4,
    output logic  [     3:0] copy_y4,
    output logic  [     2:0] copy_log2,

    // Mode map
    output logic  [3:0]            pu_x4,
    output logic  [3:0]            pu_y4,
    input  mode_t                  left_mode,
    input  mode_t                  above_mode,
    output logic                   fill_valid,
    output logic  [3:0]            fill_x4,
    output logic  [3:0]            fill_y4,
    output logic  [2:0]            fill_log2,
    output logic  [3:0][ModeW-1:0] fill_mode,

    // Commits and decision list
    output logic                    commit_req_valid,
    output logic                    commit_req_lane,
    output commit_t                 commit_req,
    input  logic                    commit_req_ready,
    output logic                    dl_wr_en,
    output logic      [DlAddrW-1:0] dl_wr_addr,
    output dl_entry_t               dl_wr_data
);

  typedef enum logic [3:0] {
    StIdle,
    StLumaSetup,
    StLumaRun,
    StChromaRun,
    StPuStart,
    StPuRun,
    StPuDone,
    StHypCmp,
    StHold,
    StFin
  } state_e;

  state_e state;
  logic fin_queued;
  logic [2:0] copy_pending;
  logic fin_overlap;
  logic req_any;
  logic req_hold;
  logic port_ready;
  logic chroma_go;
  logic chroma_done;
  hyp_t hyp_2n;
  hyp_t hyp_nxn;
  hyp_t final_hyp;

  // CU latched at start
  logic [3:0] cx4;
  logic [3:0] cy4;
  logic [2:0] clog2;
  logic do_2n;
  logic do_nxn;
  logic do_split;
  logic fb;
  logic [1:0] luma_count;
  logic [2:0][ModeW-1:0] luma_cand;
  // The 2Nx2N luma keeps the MPMs read on entry, because the mode map lookup
  // moves with the NxN unit's PU from then on
  logic [2:0][ModeW-1:0] luma_mpm;
  logic [3:0][1:0] nxn_count;
  logic [3:0][2:0][ModeW-1:0] nxn_cand;

  always_ff @(posedge clk) begin
    if (start) begin
      cx4        <= cu_x4;
      cy4        <= cu_y4;
      clog2      <= cu_log2;
      do_2n      <= has_2n;
      do_nxn     <= has_nxn && !(fallback && has_2n);
      do_split   <= tu_split;
      fb         <= fallback;
      luma_count <= fallback ? 2'd1 : cand.count;
      luma_cand  <= cand.mode;
      for (int i = 0; i < 4; i++) begin
        nxn_count[i] <= (fallback || cand_nxn[i].count == 2'd1) ? 2'd1 : 2'd2;
        nxn_cand[i]  <= cand_nxn[i].mode;
      end
    end
  end

  // Sums per slot
  logic [NumAccs-1:0][DistW-1:0] acc_dist;
  logic [NumAccs-1:0][CostSumW-1:0] acc_rate;
  logic [NumAccs-1:0][3:0] acc_pending;
  logic [ScratchSlots-1:0][15:0] luma_cbf;
  logic [ScratchSlots-1:0][1:0][15:0] chroma_cbf;
  logic [ScratchSlots-1:0] luma_clear;
  logic [ScratchSlots-1:0] chroma_clear;
  logic split_copy;
  logic [1:0] luma_block;

  tpz_tree_acc u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .luma_setup  (state == StLumaSetup),
      .luma_clear  (luma_clear | {ScratchSlots{state == StLumaSetup}}),
      .chroma_clear(chroma_clear),
      .issue       (req_valid && req_ready),
      .issue_comp  (req.comp),
      .issue_slot  (req.slot),
      .issue_spec  (req.spec),
      .done_valid  (done_valid),
      .done        (done),
      .split_copy  (split_copy),
      .split_block (luma_block),
      .acc_dist    (acc_dist),
      .acc_rate    (acc_rate),
      .acc_pending (acc_pending),
      .luma_cbf    (luma_cbf),
      .chroma_cbf  (chroma_cbf)
  );

  // 2Nx2N luma
  logic luma_valid;
  req_t luma_req;
  logic luma_take;
  logic luma_finish;
  logic [1:0] luma_win;
  logic [3:0] luma_split;
  logic luma_split_loop;
  logic [DistW-1:0] luma_dist;
  logic [CostSumW-1:0] luma_rate;
  logic [3:0] split_x4;
  logic [3:0] split_y4;
  logic [2:0] split_log2;

  tpz_tree_luma u_luma (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .cost       (cost),
      .start      (state == StLumaSetup),
      .cu_x4      (cx4),
      .cu_y4      (cy4),
      .cu_log2    (clog2),
      .count      (luma_count),
      .cand       (luma_cand),
      .split_on   (do_split),
      .mpm        (state == StLumaSetup ? mpm_list(left_mode, above_mode) : luma_mpm),
      .req_valid  (luma_valid),
      .req        (luma_req),
      .take       (luma_take),
      .trial_done (done_valid && !done.spec && done.comp == CompY && done.slot == 2'd3),
      .acc_dist   (acc_dist[ScratchSlots-1:0]),
      .acc_rate   (acc_rate[ScratchSlots-1:0]),
      .acc_pending(acc_pending[ScratchSlots-1:0]),
      .acc_clear  (luma_clear),
      .split_copy (split_copy),
      .block      (luma_block),
      .block_x4   (split_x4),
      .block_y4   (split_y4),
      .block_log2 (split_log2),
      .finish     (luma_finish),
      .win        (luma_win),
      .split      (luma_split),
      .split_loop (luma_split_loop),
      .win_dist   (luma_dist),
      .win_rate   (luma_rate)
  );

  // The transform split is never tried in a CU with an NxN hypothesis, so
  // slot 3's luma map is free for the PU winners while the 2Nx2N candidates
  // use slots 0 to 2.
  localparam logic [1:0] NxnSlot = 2'd3;

  logic nxn_start;
  logic nxn_done;
  logic pu_valid;
  req_t pu_req;
  logic pu_take;
  logic nxn_edge_valid;
  logic nxn_edge_ready;
  logic nxn_edge_lane;
  logic [LoopSlotW-1:0] nxn_edge_slot;
  logic [3:0] nxn_edge_x4;
  logic [3:0] nxn_edge_y4;
  logic pu0_done;
  mode_t pu0_mode;
  logic nxn_finish;
  logic [3:0][ModeW-1:0] nxn_mode;
  logic [3:0][1:0] nxn_blk_slot;
  logic [3:0][LoopSlotW-1:0] nxn_loop_slot;
  logic [3:0] nxn_cbf;
  logic [DistW-1:0] nxn_dist;
  logic [CostSumW-1:0] nxn_rate;

  tpz_tree_nxn u_nxn (
      .clk          (clk),
      .rst_n        (rst_n),
      .lambda       (lambda),
      .cost         (cost),
      .start        (nxn_start),
      .cu_x4        (cx4),
      .cu_y4        (cy4),
      .cu_log2      (clog2),
      .count        (nxn_count),
      .cand         (nxn_cand),
      .map_slot     (NxnSlot),
      .pu_x4        (pu_x4),
      .pu_y4        (pu_y4),
      .left_mode    (left_mode),
      .above_mode   (above_mode),
      .req_valid    (pu_valid),
      .req          (pu_req),
      .take         (pu_take),
      .done_valid   (done_valid),
      .done         (done),
      .edge_valid   (nxn_edge_valid),
      .edge_lane    (nxn_edge_lane),
      .edge_slot    (nxn_edge_slot),
      .edge_x4      (nxn_edge_x4),
      .edge_y4      (nxn_edge_y4),
      .edge_ready   (nxn_edge_ready),
      .pu0_done     (pu0_done),
      .pu0_mode     (pu0_mode),
      .finish       (nxn_finish),
      .mode         (nxn_mode),
      .blk_slot     (nxn_blk_slot),
      .blk_loop_slot(nxn_loop_slot),
      .cbf          (nxn_cbf),
      .win_dist     (nxn_dist),
      .win_rate     (nxn_rate)
  );

  // Held PU edges go into the NxN slot's map, and the held chroma edges of a
  // loop winner into the map of its hypothesis. They must not meet a luma
  // copy, and the split copy is the only one that can come while they run.
  logic chroma_edge_valid;
  logic chroma_edge_lane;
  logic [LoopSlotW-1:0] chroma_edge_slot;
  comp_e chroma_edge_comp;
  logic chroma_nxn;

  assign loop_edge_valid = (nxn_edge_valid || chroma_edge_valid) && !split_copy;
  assign loop_edge_lane = nxn_edge_valid ? nxn_edge_lane : chroma_edge_lane;
  assign loop_edge_slot = nxn_edge_valid ? nxn_edge_slot : chroma_edge_slot;
  assign loop_edge_map = nxn_edge_valid ? MapW'(NxnSlot) : MapW'(chroma_nxn);
  assign loop_edge_comp = nxn_edge_valid ? CompY : chroma_edge_comp;
  assign loop_edge_x4 = nxn_edge_valid ? nxn_edge_x4 : {1'b0, cx4[3:1]};
  assign loop_edge_y4 = nxn_edge_valid ? nxn_edge_y4 : {1'b0, cy4[3:1]};
  assign nxn_edge_ready = loop_edge_ready && !split_copy;

  // J comparison of the two hypotheses
  logic cmp_start;
  logic [2:0] cmp_feed;
  logic [2:0] best_index;
  logic cmp_done;

  tpz_tree_cmp u_cmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .lambda     (lambda),
      .start      (cmp_start),
      .count      (3'd2),
      .feed       (cmp_feed),
      .entry_ready(1'b1),
      .entry_dist (cmp_feed == 3'd0 ? hyp_2n.distortion : hyp_nxn.distortion),
      .entry_rate (cmp_feed == 3'd0 ? hyp_2n.rate : hyp_nxn.rate),
      .best_index (best_index),
      .done       (cmp_done)
  );

  // Chroma
  logic cu_8x8;
  mode_t chroma_luma;
  logic [3:0] chroma_split;
  logic chroma_valid;
  logic chroma_late;
  req_t chroma_req;
  logic chroma_take;
  logic chroma_idle;
  logic [1:0] chroma_best_slot;
  logic [2:0] chroma_best_cand;
  logic [DistW-1:0] chroma_best_dist;
  logic [CostSumW-1:0] chroma_best_rate;
  logic [1:0][15:0] chroma_best_cbf;
  logic chroma_best_loop;
  logic [LoopSlotW-1:0] chroma_best_loop_slot;
  chroma_pick_t chroma_best;

  assign cu_8x8 = clog2 == 3'd3;

  tpz_tree_chroma u_chroma (
      .clk           (clk),
      .rst_n         (rst_n),
      .lambda        (lambda),
      .dm_cost       (CostSumW'(cost[CostChromaDm])),
      .other_cost    (CostSumW'(cost[CostChromaOther])),
      .cu_x4         (cx4),
      .cu_y4         (cy4),
      .cu_log2       (clog2),
      .fallback      (fb),
      .cu_start      (state == StLumaSetup || state == StPuStart),
      .upper_slots   (do_nxn || !do_split),
      .luma_count    (do_2n ? luma_count : 2'd0),
      .luma_cand     (luma_cand),
      .pu0_count     (do_nxn ? nxn_count[0] : 2'd0),
      .pu0_cand      (nxn_cand[0][1:0]),
      .pu0_done      (pu0_done),
      .pu0_mode      (pu0_mode),
      .start         (chroma_go),
      .luma_mode     (chroma_luma),
      .split         (chroma_split),
      .loop_map      ({1'b0, chroma_nxn}),
      .idle          (chroma_idle),
      .done          (chroma_done),
      .best_slot     (chroma_best_slot),
      .best_dist     (chroma_best_dist),
      .best_rate     (chroma_best_rate),
      .best_cand     (chroma_best_cand),
      .best_cbf      (chroma_best_cbf),
      .best_loop     (chroma_best_loop),
      .best_loop_slot(chroma_best_loop_slot),
      .req_valid     (chroma_valid),
      .req_late      (chroma_late),
      .req           (chroma_req),
      .take          (chroma_take),
      .done_valid    (done_valid),
      .done_in       (done),
      .edge_valid    (chroma_edge_valid),
      .edge_lane     (chroma_edge_lane),
      .edge_slot     (chroma_edge_slot),
      .edge_comp     (chroma_edge_comp),
      .edge_ready    (loop_edge_ready && !split_copy && !nxn_edge_valid),
      .acc_dist      (acc_dist[NumAccs-1:ScratchSlots]),
      .acc_rate      (acc_rate[NumAccs-1:ScratchSlots]),
      .acc_pending   (acc_pending[NumAccs-1:ScratchSlots]),
      .acc_cbf       (chroma_cbf),
      .clear         (chroma_clear)
  );

  assign chroma_best = '{
          slot: chroma_best_slot,
          loop: chroma_best_loop,
          loop_slot: chroma_best_loop_slot,
          cbf: chroma_best_cbf,
          idx: chroma_best_cand
      };

  // Request order: luma chain jobs, NxN PUs, the chroma groups of a larger CU,
  // the other luma candidates, and last the up-front chroma runs of an 8x8 CU,
  // which no decision waits on before the luma's.
  logic luma_first;
  logic pu_first;
  logic chroma_first;

  assign luma_first = luma_valid && luma_req.chain;
  assign pu_first = !luma_first && pu_valid;
  assign chroma_first = !luma_first && !pu_valid && chroma_valid && !(chroma_late && luma_valid);
  assign req_any = luma_valid || pu_valid || chroma_valid;
  assign req = pu_first ? pu_req : chroma_first ? chroma_req : luma_req;
  assign luma_take = luma_valid && !pu_first && !chroma_first && port_ready;
  assign pu_take = pu_first && port_ready;
  assign chroma_take = chroma_first && port_ready;

  // A chroma request waits for the copy of its component by the finalize
  // before it, because it reads the kept CU's units from the final map and
  // shares the banks' port with the copy
  assign req_hold = copy_pending[req.comp];
  assign req_valid = req_any && !req_hold;
  assign port_ready = req_ready && !req_hold;

  // Chroma results are held apart and added once the luma side is done,
  // because either side may finish first
  logic chroma_2n_early;
  logic chroma_2n_started;
  logic chroma_2n_redo;
  logic chroma_2n_redo_now;
  logic chroma_2n_done;
  logic [DistW-1:0] chroma_2n_dist;
  logic [CostSumW-1:0] chroma_2n_rate;
  logic luma_2n_done;
  logic chroma_2n_go;
  logic nxn_chroma_started;
  logic nxn_chroma_done;
  logic nxn_chroma_go;
  logic [DistW-1:0] nxn_chroma_dist;
  logic [CostSumW-1:0] nxn_chroma_rate;

  // An 8x8 CU picks each hypothesis' chroma as soon as its luma is decided,
  // the NxN one from the mode of PU 0
  assign nxn_chroma_go = do_nxn && (state == StLumaRun || state == StPuRun || state == StPuDone)
      && pu0_done && !nxn_chroma_started && chroma_idle && !chroma_go;
  assign chroma_2n_go = cu_8x8 && do_2n && (luma_2n_done || state == StLumaRun && luma_finish)
      && !chroma_2n_started && chroma_idle && !chroma_go && !nxn_chroma_go;

  // Large blocks are left out because their chroma would hold up the luma
  // candidates in the lanes when it has to run again.
  assign chroma_2n_early = !cu_8x8 && (luma_count == 2'd1 && !do_split
      || clog2 == 3'd4 && !do_split);
  assign chroma_2n_redo_now = state == StLumaRun && luma_finish && chroma_2n_started
      && luma_win != 2'd0;

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      chroma_go <= 1'b0;
      eval_done <= 1'b0;
      nxn_chroma_started <= 1'b0;
      nxn_chroma_done <= 1'b0;
      chroma_2n_started <= 1'b0;
      chroma_2n_redo <= 1'b0;
      chroma_2n_done <= 1'b0;
      luma_2n_done <= 1'b0;
      nxn_done <= 1'b0;
    end else begin
      eval_done <= 1'b0;
      chroma_go <= 1'b0;

      if (nxn_start) begin
        nxn_done <= 1'b0;
        nxn_chroma_started <= 1'b0;
        nxn_chroma_done <= 1'b0;
        hyp_nxn <= '0;
        hyp_nxn.part_nxn <= 1'b1;
      end

      case (state)
        StIdle: begin
          if (start) state <= has_2n ? StLumaSetup : StPuStart;
        end

        // 2Nx2N luma
        StLumaSetup: begin
          chroma_2n_done <= 1'b0;
          chroma_2n_started <= chroma_2n_early;
          chroma_2n_redo <= 1'b0;
          luma_2n_done <= 1'b0;
          luma_mpm <= mpm_list(left_mode, above_mode);
          if (chroma_2n_early) begin
            chroma_luma <= luma_cand[0];
            chroma_split <= '0;
            chroma_go <= 1'b1;
            chroma_nxn <= 1'b0;
          end
          state <= StLumaRun;
        end
        StLumaRun: begin
          if (luma_finish) begin
            hyp_2n.part_nxn  <= 1'b0;
            hyp_2n.luma_slot <= luma_win;
            for (int b = 0; b < 4; b++) hyp_2n.blk_slot[b] <= luma_split[b] ? 2'd3 : luma_win;
            for (int b = 0; b < 4; b++) begin
              hyp_2n.blk_loop[b] <= luma_split_loop && luma_split[b];
              hyp_2n.blk_loop_slot[b] <= TrialLoopSlot + LoopSlotW'(b);
            end
            hyp_2n.split <= luma_split;
            hyp_2n.luma_cbf <= luma_cbf[luma_win];
            hyp_2n.mode <= {4{luma_cand[luma_win]}};
            hyp_2n.distortion <= luma_dist;
            hyp_2n.rate <= luma_rate;
            luma_2n_done <= 1'b1;
            if (!chroma_2n_started && !cu_8x8) begin
              chroma_luma <= luma_cand[luma_win];
              chroma_split <= luma_split;
              chroma_go <= 1'b1;
              chroma_nxn <= 1'b0;
              chroma_2n_started <= 1'b1;
            end
            // A first chroma run that is already back is dropped as well
            if (chroma_2n_redo_now) begin
              chroma_2n_redo <= 1'b1;
              chroma_2n_done <= 1'b0;
            end
            state <= do_nxn ? StPuRun : StChromaRun;
          end
        end
        StChromaRun: begin
          if (chroma_done && !chroma_2n_redo) begin
            hyp_2n.distortion <= hyp_2n.distortion + chroma_best_dist;
            hyp_2n.rate <= hyp_2n.rate + chroma_best_rate;
            eval_done <= 1'b1;
            state <= StHold;
          end else if (chroma_2n_done) begin
            hyp_2n.distortion <= hyp_2n.distortion + chroma_2n_dist;
            hyp_2n.rate <= hyp_2n.rate + chroma_2n_rate;
            eval_done <= 1'b1;
            state <= StHold;
          end
        end

        // NxN without a 2Nx2N hypothesis
        StPuStart: state <= StPuRun;
        StPuRun: begin
          if (nxn_done) state <= StPuDone;
        end
        StPuDone: begin
          if (nxn_chroma_done && (!do_2n || chroma_2n_done)) begin
            hyp_nxn.distortion <= hyp_nxn.distortion + nxn_chroma_dist;
            hyp_nxn.rate <= hyp_nxn.rate + nxn_chroma_rate + CostSumW'(cost[CostPartNxN]);
            hyp_2n.distortion <= hyp_2n.distortion + chroma_2n_dist;
            hyp_2n.rate <= hyp_2n.rate + chroma_2n_rate;
            eval_done <= !do_2n;
            state <= do_2n ? StHypCmp : StHold;
          end
        end

        StHypCmp: begin
          if (cmp_done) begin
            eval_done <= 1'b1;
            state <= StHold;
          end
        end
        // The next CU may start in the cycle the finalize does
        StHold: begin
          if (start) begin
            state <= has_2n ? StLumaSetup : StPuStart;
          end else if (fin_start) begin
            state <= StFin;
          end
        end

        // The list goes on in the background once the commits are queued
        StFin: begin
          if (start) begin
            state <= has_2n ? StLumaSetup : StPuStart;
          end else if (fin_queued || !fin_busy) begin
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase

      // NxN luma, which may finish before the 2Nx2N luma
      if (nxn_finish) begin
        nxn_done <= 1'b1;
        hyp_nxn.luma_slot <= NxnSlot;
        hyp_nxn.mode <= nxn_mode;
        hyp_nxn.blk_slot <= nxn_blk_slot;
        hyp_nxn.blk_loop <= 4'b1111;
        hyp_nxn.blk_loop_slot <= nxn_loop_slot;
        hyp_nxn.luma_cbf <= {12'd0, nxn_cbf};
        hyp_nxn.distortion <= nxn_dist;
        hyp_nxn.rate <= nxn_rate;
      end

      // Both hypotheses of an 8x8 CU code the same 4x4 chroma blocks from the
      // same references, so a hypothesis whose mode the other one has already
      // picked for takes that choice as it is
      if (nxn_chroma_go) begin
        nxn_chroma_started <= 1'b1;
        if (do_2n && chroma_2n_done && pu0_mode == hyp_2n.mode[0]) begin
          hyp_nxn.chroma  <= hyp_2n.chroma;
          nxn_chroma_dist <= chroma_2n_dist;
          nxn_chroma_rate <= chroma_2n_rate;
          nxn_chroma_done <= 1'b1;
        end else begin
          chroma_luma <= pu0_mode;
          chroma_split <= '0;
          chroma_go <= 1'b1;
          chroma_nxn <= 1'b1;
        end
      end
      // The winner's mode is read from the luma unit, because the pick may
      // start in the cycle the luma finishes
      if (chroma_2n_go) begin
        chroma_2n_started <= 1'b1;
        if (do_nxn && nxn_chroma_done && pu0_mode == luma_cand[luma_win]) begin
          hyp_2n.chroma  <= hyp_nxn.chroma;
          chroma_2n_dist <= nxn_chroma_dist;
          chroma_2n_rate <= nxn_chroma_rate;
          chroma_2n_done <= 1'b1;
        end else begin
          chroma_luma <= luma_cand[luma_win];
          chroma_split <= '0;
          chroma_go <= 1'b1;
          chroma_nxn <= 1'b0;
        end
      end

      // Chroma again in the winner's mode
      if (chroma_2n_redo && chroma_idle && !chroma_go) begin
        chroma_luma <= luma_cand[luma_win];
        chroma_split <= luma_split;
        chroma_go <= 1'b1;
        chroma_2n_redo <= 1'b0;
      end

      // Chroma winner into its hypothesis
      if (chroma_done) begin
        if (!chroma_nxn && !chroma_2n_redo && !chroma_2n_redo_now) begin
          hyp_2n.chroma  <= chroma_best;
          chroma_2n_dist <= chroma_best_dist;
          chroma_2n_rate <= chroma_best_rate;
          chroma_2n_done <= 1'b1;
        end else if (chroma_nxn) begin
          hyp_nxn.chroma  <= chroma_best;
          nxn_chroma_dist <= chroma_best_dist;
          nxn_chroma_rate <= chroma_best_rate;
          nxn_chroma_done <= 1'b1;
        end
      end
    end
  end

  assign nxn_start = do_nxn && (state == StLumaSetup || state == StPuStart);
  assign cmp_start = state == StPuDone && nxn_chroma_done && chroma_2n_done && do_2n;

  // Both hypotheses and the comparison hold still until the next CU starts
  assign final_hyp = (do_nxn && (!do_2n || best_index == 3'd1)) ? hyp_nxn : hyp_2n;
  assign hyp_dist  = final_hyp.distortion;
  assign hyp_rate  = final_hyp.rate;

  // A CU apart from the kept one may start before the kept CU's commits are
  // queued, because the commit check of the lanes compares scratch words by
  // position. Loop slots are not positional, so a winner committed from the
  // loop stores holds the next CU until its commits are queued.
  assign fin_overlap = overlap(
      '{comp: CompY, x4: cu_x4, y4: cu_y4, log2: cu_log2},
      '{comp: CompY, x4: cx4, y4: cy4, log2: clog2}
  ) || final_hyp.blk_loop != '0;
  assign ready = state == StIdle || state == StHold && !(fin_start && fin_overlap)
      || state == StFin && !fin_overlap;

  // Finalize of the kept CU, which also carries the split copy of the luma
  tpz_tree_fin u_fin (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state == StHold && fin_start),
      .hyp_in          (final_hyp),
      .cu_x4_in        (cx4),
      .cu_y4_in        (cy4),
      .cu_log2_in      (clog2),
      .fs_half         (fs_half),
      .dl_addr         (fin_dl_addr),
      .split_count_in  (fin_split_count),
      .split_bits_in   (fin_split_bits),
      .busy            (fin_busy),
      .queued          (fin_queued),
      .copy_pending    (copy_pending),
      .done            (fin_done),
      .dl_next         (fin_dl_next),
      .split_copy      (split_copy),
      .split_x4        (split_x4),
      .split_y4        (split_y4),
      .split_log2      (split_log2),
      .copy_valid      (copy_valid),
      .copy_from       (copy_from),
      .copy_to         (copy_to),
      .copy_comp       (copy_comp),
      .copy_x4         (copy_x4),
      .copy_y4         (copy_y4),
      .copy_log2       (copy_log2),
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

endmodule
