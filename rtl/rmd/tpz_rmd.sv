// Rough mode decision on original samples, one CTU ahead of the encoder
//
// The walk lists the blocks of every searched PU, depth by depth. The gather
// reads each block's references and original rows while the scoring side
// predicts the block before it in every mode of its list and sorts the costs.
// The best candidates go into the free half of the candidate store. The rough
// split choices are decided as the PUs are ranked and are complete when the
// half is handed to tpz_tree with the CTU.
module tpz_rmd
  import tpz_pkg::*;
  import tpz_rmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tpz_cfg_if.unit      cfg,
    tpz_ctu_if.sink      ctu_in,
    tpz_src_rd_if.reader src_rd,
    tpz_ctu_if.source    ctu_out,
    tpz_cand_rd_if.store cand_rd
);

  localparam int unsigned LambdaW = LambdaRmdW + 2;

  typedef enum logic [2:0] {
    StIdle,
    StSetupRing,
    StSetupTables,
    StRun,
    StDone
  } state_e;

  state_e state;

  // CTU context
  ctu_desc_t desc;
  pre_res_t pre;
  logic [WidthW-1:0] width;
  logic [HeightW-1:0] height;
  logic bit_depth_10;
  logic bank;
  logic strong_smooth;
  logic [DepthW-1:0] depth_min;
  logic [DepthW-1:0] depth_max;
  logic rough_split;
  logic [SplitMarginW-1:0] split_margin;
  logic [NumDepths-1:0][RmdCapW-1:0] rmd_cap;
  logic [NumDepths-1:0][RdoCountW-1:0] rdo_count;
  logic [LambdaW-1:0] lambda;
  cost_t cost_prev1;
  cost_t cost_prev0;
  cost_t [2:0] cost_mpm;
  cost_t cost_rem;
  logic wr_half;
  logic [1:0] half_busy;
  logic out_valid;
  logic start;

  assign start = state == StSetupTables;

  // Walk
  logic   block_valid;
  logic   block_ready;
  block_t block;

  tpz_rmd_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .ctu_x      (desc.ctu_x),
      .ctu_y      (desc.ctu_y),
      .width      (width),
      .height     (height),
      .depth_min  (depth_min),
      .depth_max  (depth_max),
      .block_valid(block_valid),
      .block_ready(block_ready),
      .block      (block)
  );

  // Gather and reference preparation
  logic prep_idle;
  logic load;
  block_t load_block;
  logic [1:0] load_third;
  cref_t load_refs;
  logic [RefUnits-1:0] load_avail;
  logic orig_wr_en;
  logic [BeatW+1:0] orig_wr_addr;
  logic [SrcWordW-1:0] orig_wr_data;
  logic ctx_valid;
  logic ctx_take;
  ctx_t ctx;

  tpz_rmd_gather u_gather (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .ctu_x       (desc.ctu_x),
      .ctu_y       (desc.ctu_y),
      .slot        (desc.slot),
      .width       (width),
      .height      (height),
      .block_valid (block_valid),
      .block_ready (block_ready),
      .block_in    (block),
      .src_rd      (src_rd),
      .orig_wr_en  (orig_wr_en),
      .orig_wr_addr(orig_wr_addr),
      .orig_wr_data(orig_wr_data),
      .prep_idle   (prep_idle),
      .load        (load),
      .load_block  (load_block),
      .load_third  (load_third),
      .load_refs   (load_refs),
      .load_avail  (load_avail)
  );

  tpz_rmd_prep u_prep (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .bit_depth_10 (bit_depth_10),
      .strong_smooth(strong_smooth),
      .idle         (prep_idle),
      .load         (load),
      .load_block   (load_block),
      .load_third   (load_third),
      .load_refs    (load_refs),
      .load_avail   (load_avail),
      .ctx_valid    (ctx_valid),
      .ctx_take     (ctx_take),
      .ctx          (ctx)
  );

  // Original beats in thirds: the block being read, the one waiting in the
  // context and the one being scored
  logic orig_rd_en;
  logic [BeatW+1:0] orig_rd_addr;
  beat_samples_t orig_rd_data;

  tpz_ram_1r1w #(
      .Depth(3 * 32),
      .Width(SrcWordW)
  ) u_orig (
      .clk    (clk),
      .wr_en  (orig_wr_en),
      .wr_addr(orig_wr_addr),
      .wr_data(orig_wr_data),
      .rd_en  (orig_rd_en),
      .rd_addr(orig_rd_addr),
      .rd_data(orig_rd_data)
  );

  // Scoring
  logic pred_valid;
  cand_tag_t pred_tag;
  cref_t pred_plain;
  cref_t pred_smooth;
  sample_t pred_dc;
  logic res_valid;
  cand_tag_t res_tag;
  beat_resid_t res;
  logic satd_valid;
  cand_tag_t satd_tag;
  logic [SatdW-1:0] satd;
  logic [SatdW-1:0] pair_satd;
  logic store_wr_en;
  logic [PuIdxW-1:0] store_wr_pu;
  cand_t store_wr_entry;
  pu_t store_wr_at;
  logic [JrmdW-1:0] store_wr_jrmd;
  logic done;

  tpz_rmd_score u_score (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .left_ctu      (desc.ctu_x != '0),
      .rmd_cap       (rmd_cap),
      .rdo_count     (rdo_count),
      .lambda        (lambda),
      .cost_prev1    (cost_prev1),
      .cost_prev0    (cost_prev0),
      .cost_mpm      (cost_mpm),
      .cost_rem      (cost_rem),
      .ctx_valid     (ctx_valid),
      .ctx_take      (ctx_take),
      .ctx           (ctx),
      .pred_valid    (pred_valid),
      .pred_tag      (pred_tag),
      .pred_plain    (pred_plain),
      .pred_smooth   (pred_smooth),
      .pred_dc       (pred_dc),
      .satd_valid    (satd_valid),
      .satd_tag      (satd_tag),
      .satd          (satd),
      .pair_satd     (pair_satd),
      .store_wr_en   (store_wr_en),
      .store_wr_pu   (store_wr_pu),
      .store_wr_entry(store_wr_entry),
      .store_wr_at   (store_wr_at),
      .store_wr_jrmd (store_wr_jrmd),
      .done          (done)
  );

  tpz_rmd_pred u_pred (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (pred_valid),
      .in_tag      (pred_tag),
      .plain       (pred_plain),
      .smooth      (pred_smooth),
      .dc          (pred_dc),
      .bit_depth_10(bit_depth_10),
      .orig_rd_en  (orig_rd_en),
      .orig_rd_addr(orig_rd_addr),
      .orig_rd_data(orig_rd_data),
      .res_valid   (res_valid),
      .res_tag     (res_tag),
      .res         (res)
  );

  tpz_rmd_satd u_satd (
      .clk       (clk),
      .rst_n     (rst_n),
      .res_valid (res_valid),
      .res_tag   (res_tag),
      .res       (res),
      .satd_valid(satd_valid),
      .satd_tag  (satd_tag),
      .satd      (satd),
      .pair_satd (pair_satd)
  );

  // Rough split choice
  logic choice_wr_en;
  logic [NarrowPuW-1:0] choice_wr_pu;
  narrow_e choice_wr_value;

  tpz_rmd_narrow u_narrow (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .depth_max      (depth_max),
      .rough_split    (rough_split),
      .split_margin   (split_margin),
      .cost_wr_en     (store_wr_en),
      .cost_wr_pu     (store_wr_at),
      .cost_wr_jrmd   (store_wr_jrmd),
      .choice_wr_en   (choice_wr_en),
      .choice_wr_pu   (choice_wr_pu),
      .choice_wr_value(choice_wr_value)
  );

  tpz_rmd_cand_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (start),
      .clear_half     (wr_half),
      .wr_en          (store_wr_en),
      .wr_half        (wr_half),
      .wr_pu          (store_wr_pu),
      .wr_entry       (store_wr_entry),
      .choice_wr_en   (choice_wr_en),
      .choice_wr_pu   (choice_wr_pu),
      .choice_wr_value(choice_wr_value),
      .cand_rd        (cand_rd)
  );

  // CTU sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      out_valid <= 1'b0;
      wr_half <= 1'b0;
      half_busy <= '0;
    end else begin
      if (cand_rd.release_valid) half_busy[cand_rd.half] <= 1'b0;

      case (state)
        StIdle: if (ctu_in.valid && !half_busy[wr_half]) state <= StSetupRing;
        StSetupRing: state <= StSetupTables;
        StSetupTables: state <= StRun;
        StRun: begin
          if (done) begin
            out_valid <= 1'b1;
            state <= StDone;
          end
        end
        StDone: begin
          if (ctu_out.ready) begin
            out_valid <= 1'b0;
            half_busy[wr_half] <= 1'b1;
            wr_half <= ~wr_half;
            state <= StIdle;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Configuration of the CTU, latched at its start
  always_ff @(posedge clk) begin
    if (state == StIdle && ctu_in.valid && !half_busy[wr_half]) begin
      desc <= ctu_in.desc;
      pre  <= ctu_in.pre;
    end
    if (state == StSetupRing) begin
      width <= cfg.ring[desc.tag].width;
      height <= cfg.ring[desc.tag].height;
      bit_depth_10 <= cfg.ring[desc.tag].bit_depth_10;
      bank <= cfg.ring[desc.tag].bank;
      strong_smooth <= cfg.ring[desc.tag].strong_smooth;
      depth_min <= cfg.ring[desc.tag].depth_min;
      depth_max <= cfg.ring[desc.tag].depth_max;
      rough_split <= cfg.ring[desc.tag].rough_split;
      split_margin <= cfg.ring[desc.tag].split_margin;
      rmd_cap <= cfg.ring[desc.tag].rmd_cap;
      rdo_count <= cfg.ring[desc.tag].rdo_count;
    end
    if (state == StSetupTables) begin
      lambda <= LambdaW'(cfg.tables[bank].lambda_rmd[desc.qp]) << (bit_depth_10 ? 2 : 0);
      cost_prev1 <= cfg.tables[bank].cost[CostPrevFlag1];
      cost_prev0 <= cfg.tables[bank].cost[CostPrevFlag0];
      cost_mpm[0] <= cfg.tables[bank].cost[CostMpmIdx0];
      cost_mpm[1] <= cfg.tables[bank].cost[CostMpmIdx1];
      cost_mpm[2] <= cfg.tables[bank].cost[CostMpmIdx2];
      cost_rem <= cfg.tables[bank].cost[CostRemMode];
    end
  end

  assign ctu_in.ready = state == StIdle && !half_busy[wr_half];
  assign ctu_out.valid = out_valid;
  assign ctu_out.desc = desc;
  assign ctu_out.pre = pre;
  assign ctu_out.cand_half = wr_half;

endmodule
