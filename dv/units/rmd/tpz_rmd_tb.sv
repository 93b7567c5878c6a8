// tpz_rmd with its interfaces brought out to flat ports for the C++ testbench
module tpz_rmd_tb
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring entry write
    input logic                                   cfg_write,
    input tag_t                                   cfg_tag,
    input logic [      WidthW-1:0]                cfg_width,
    input logic [     HeightW-1:0]                cfg_height,
    input logic                                   cfg_bit_depth_10,
    input logic                                   cfg_bank,
    input qp_t                                    cfg_qp,
    input logic [      DepthW-1:0]                cfg_depth_min,
    input logic [      DepthW-1:0]                cfg_depth_max,
    input logic                                   cfg_strong_smooth,
    input logic                                   cfg_rough_split,
    input logic [SplitMarginW-1:0]                cfg_split_margin,
    input logic [   NumDepths-1:0][  RmdCapW-1:0] cfg_rmd_cap,
    input logic [   NumDepths-1:0][RdoCountW-1:0] cfg_rdo_count,

    // Rate table write: field 0 LAMBDA_RDO, 1 LAMBDA_RMD, 2 COST
    input logic                  table_write,
    input logic                  table_bank,
    input logic [           1:0] table_field,
    input logic [           5:0] table_index,
    input logic [LambdaRdoW-1:0] table_value,

    // CTU in
    input  logic                 in_valid,
    output logic                 in_ready,
    input  tag_t                 in_tag,
    input  logic     [CtuXW-1:0] in_ctu_x,
    input  logic     [CtuYW-1:0] in_ctu_y,
    input  qp_t                  in_qp,
    input  logic                 in_first,
    input  logic                 in_last,
    input  slot_t                in_slot,
    input  pre_res_t             in_pre,

    // Source slot reads
    output logic                 src_en,
    output slot_t                src_slot,
    output logic  [SrcAddrW-1:0] src_addr,
    input  logic  [SrcWordW-1:0] src_rdata,

    // CTU out
    output logic                 out_valid,
    input  logic                 out_ready,
    output tag_t                 out_tag,
    output logic     [CtuXW-1:0] out_ctu_x,
    output logic     [CtuYW-1:0] out_ctu_y,
    output qp_t                  out_qp,
    output logic                 out_first,
    output logic                 out_last,
    output slot_t                out_slot,
    output pre_res_t             out_pre,
    output logic                 out_half,

    // Candidate store reads
    input  logic                 cand_en,
    input  logic                 cand_half,
    input  logic    [PuIdxW-1:0] cand_pu,
    input  logic                 cand_release,
    output logic    [       1:0] cand_count,
    output mode_t   [       2:0] cand_mode,
    output narrow_e              cand_narrow
);

  tpz_cfg_if cfg ();
  tpz_ctu_if ctu_in ();
  tpz_src_rd_if src_rd ();
  tpz_ctu_if ctu_out ();
  tpz_cand_rd_if cand_rd ();

  // tpz_rmd does not read the guard limits, so they keep their reset values
  localparam logic [15:0] GuardReset = 16'h0A28;

  // Ring entries
  cfg_t entry;

  always_comb begin
    entry = '0;
    entry.pic_id = PicIdW'(cfg_tag);
    entry.width = cfg_width;
    entry.height = cfg_height;
    entry.format = FmtP010;
    entry.bit_depth_10 = cfg_bit_depth_10;
    entry.bank = cfg_bank;
    entry.qp = cfg_qp;
    entry.depth_min = cfg_depth_min;
    entry.depth_max = cfg_depth_max;
    entry.tu_split = 1'b1;
    entry.strong_smooth = cfg_strong_smooth;
    entry.rough_split = cfg_rough_split;
    entry.split_margin = cfg_split_margin;
    entry.rmd_cap = cfg_rmd_cap;
    entry.rdo_count = cfg_rdo_count;
    entry.guard_split = GuardReset;
    entry.guard_fallback = GuardReset;
  end

  tpz_cfg_loader u_cfg_loader (
      .clk        (clk),
      .cfg_write  (cfg_write),
      .cfg_tag    (cfg_tag),
      .cfg_entry  (entry),
      .table_write(table_write),
      .table_bank (table_bank),
      .table_field(table_field),
      .table_index(table_index),
      .table_value(table_value),
      .cfg        (cfg.ctl)
  );

  // CTU in
  assign ctu_in.valid = in_valid;
  assign in_ready = ctu_in.ready;
  assign ctu_in.desc.tag = in_tag;
  assign ctu_in.desc.ctu_x = in_ctu_x;
  assign ctu_in.desc.ctu_y = in_ctu_y;
  assign ctu_in.desc.qp = in_qp;
  assign ctu_in.desc.first = in_first;
  assign ctu_in.desc.last = in_last;
  assign ctu_in.desc.slot = in_slot;
  assign ctu_in.pre = in_pre;
  assign ctu_in.cand_half = 1'b0;

  // Source slot
  assign src_en = src_rd.en;
  assign src_slot = src_rd.slot;
  assign src_addr = src_rd.addr;
  assign src_rd.rdata = src_rdata;

  // CTU out
  assign out_valid = ctu_out.valid;
  assign ctu_out.ready = out_ready;
  assign out_tag = ctu_out.desc.tag;
  assign out_ctu_x = ctu_out.desc.ctu_x;
  assign out_ctu_y = ctu_out.desc.ctu_y;
  assign out_qp = ctu_out.desc.qp;
  assign out_first = ctu_out.desc.first;
  assign out_last = ctu_out.desc.last;
  assign out_slot = ctu_out.desc.slot;
  assign out_pre = ctu_out.pre;
  assign out_half = ctu_out.cand_half;

  // Candidate store
  assign cand_rd.en = cand_en;
  assign cand_rd.half = cand_half;
  assign cand_rd.pu = cand_pu;
  assign cand_rd.release_valid = cand_release;
  assign cand_count = cand_rd.rdata.count;
  assign cand_mode = cand_rd.rdata.mode;
  assign cand_narrow = cand_rd.narrow;

  tpz_rmd u_rmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ctu_in (ctu_in.sink),
      .src_rd (src_rd.reader),
      .ctu_out(ctu_out.source),
      .cand_rd(cand_rd.store)
  );

endmodule
