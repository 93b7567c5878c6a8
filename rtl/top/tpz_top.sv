// Tupiza-IMD top level
module tpz_top
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // AXI4 read manager
    output logic [  3:0] arid,
    output logic [ 39:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic [  3:0] arcache,
    output logic [  2:0] arprot,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  3:0] rid,
    input  logic [127:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready,

    // Syntax stream
    output logic [StreamW-1:0] syn_tdata,
    output logic               syn_tvalid,
    input  logic               syn_tready,
    output logic               syn_tlast,
    output logic [ TuserW-1:0] syn_tuser,

    // Reconstruction stream
    output logic [StreamW-1:0] rec_tdata,
    output logic               rec_tvalid,
    input  logic               rec_tready,
    output logic               rec_tlast,
    output logic [ TuserW-1:0] rec_tuser
);

  tpz_cfg_if cfg ();
  tpz_pic_if pic ();
  tpz_done_if pic_done ();
  tpz_desc_if fetch_to_pre ();
  tpz_ctu_if pre_to_rmd ();
  tpz_ctu_if rmd_to_tree ();
  tpz_desc_if tree_to_rdo ();
  tpz_done_ctu_if tree_to_out ();
  tpz_ds_rd_if pre_ds_rd ();
  tpz_src_rd_if rmd_src_rd ();
  tpz_src_rd_if rdo_src_rd ();
  tpz_slot_if slot_free ();
  tpz_cand_rd_if cand_rd ();
  tpz_job_if job0 ();
  tpz_job_if job1 ();
  tpz_result_if result0 ();
  tpz_result_if result1 ();
  tpz_commit_if commit0 ();
  tpz_commit_if commit1 ();
  tpz_fs_wr_if fs_wr0 ();
  tpz_fs_wr_if fs_wr1 ();
  tpz_fs_rd_if fs_rd ();

  tpz_ctl u_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq),
      .cfg     (cfg.ctl),
      .pic     (pic.source),
      .pic_done(pic_done.sink)
  );

  tpz_fetch u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .arid     (arid),
      .araddr   (araddr),
      .arlen    (arlen),
      .arsize   (arsize),
      .arburst  (arburst),
      .arcache  (arcache),
      .arprot   (arprot),
      .arvalid  (arvalid),
      .arready  (arready),
      .rid      (rid),
      .rdata    (rdata),
      .rresp    (rresp),
      .rlast    (rlast),
      .rvalid   (rvalid),
      .rready   (rready),
      .cfg      (cfg.unit),
      .pic      (pic.sink),
      .ctu_out  (fetch_to_pre.source),
      .ds_rd    (pre_ds_rd.ring),
      .rmd_rd   (rmd_src_rd.ring),
      .rdo_rd   (rdo_src_rd.ring),
      .slot_free(slot_free.sink)
  );

  tpz_pre u_pre (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ctu_in (fetch_to_pre.sink),
      .ds_rd  (pre_ds_rd.reader),
      .ctu_out(pre_to_rmd.source)
  );

  tpz_rmd u_rmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ctu_in (pre_to_rmd.sink),
      .src_rd (rmd_src_rd.reader),
      .ctu_out(rmd_to_tree.source),
      .cand_rd(cand_rd.store)
  );

  tpz_tree u_tree (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .ctu_in (rmd_to_tree.sink),
      .cand_rd(cand_rd.reader),
      .rdo_ctu(tree_to_rdo.source),
      .job0   (job0.source),
      .job1   (job1.source),
      .result0(result0.sink),
      .result1(result1.sink),
      .commit0(commit0.source),
      .commit1(commit1.source),
      .fs_wr0 (fs_wr0.store),
      .fs_wr1 (fs_wr1.store),
      .fs_rd  (fs_rd.store),
      .ctu_out(tree_to_out.source)
  );

  tpz_rdo u_rdo (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.unit),
      .ctu_in   (tree_to_rdo.sink),
      .src_rd   (rdo_src_rd.reader),
      .slot_free(slot_free.source),
      .job0     (job0.sink),
      .job1     (job1.sink),
      .result0  (result0.source),
      .result1  (result1.source),
      .commit0  (commit0.sink),
      .commit1  (commit1.sink),
      .fs_wr0   (fs_wr0.lane),
      .fs_wr1   (fs_wr1.lane)
  );

  tpz_out u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.unit),
      .ctu_in    (tree_to_out.sink),
      .fs_rd     (fs_rd.reader),
      .pic_done  (pic_done.source),
      .syn_tdata (syn_tdata),
      .syn_tvalid(syn_tvalid),
      .syn_tready(syn_tready),
      .syn_tlast (syn_tlast),
      .syn_tuser (syn_tuser),
      .rec_tdata (rec_tdata),
      .rec_tvalid(rec_tvalid),
      .rec_tready(rec_tready),
      .rec_tlast (rec_tlast),
      .rec_tuser (rec_tuser)
  );

endmodule
