// tpz_rdo with its interfaces brought out to flat ports for the C++ testbench
module tpz_rdo_tb
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring entry write
    input logic                      cfg_write,
    input tag_t                      cfg_tag,
    input logic        [ PicIdW-1:0] cfg_pic_id,
    input logic        [ WidthW-1:0] cfg_width,
    input logic        [HeightW-1:0] cfg_height,
    input logic                      cfg_bit_depth_10,
    input logic                      cfg_bank,
    input qp_t                       cfg_qp,
    input logic signed [        4:0] cfg_cb_qp_offset,
    input logic signed [        4:0] cfg_cr_qp_offset,
    input logic                      cfg_strong_smooth,

    // Rate table write: field 0 LAMBDA_RDO, 1 LAMBDA_RMD, 2 COST
    input logic                  table_write,
    input logic                  table_bank,
    input logic [           1:0] table_field,
    input logic [           5:0] table_index,
    input logic [LambdaRdoW-1:0] table_value,

    // CTU start
    input  logic              ctu_valid,
    output logic              ctu_ready,
    input  tag_t              ctu_tag,
    input  logic  [CtuXW-1:0] ctu_x,
    input  logic  [CtuYW-1:0] ctu_y,
    input  qp_t               ctu_qp,
    input  logic              ctu_first,
    input  logic              ctu_last,
    input  slot_t             ctu_slot,

    // Source slot reads and return
    output logic                 src_en,
    output slot_t                src_slot,
    output logic  [SrcAddrW-1:0] src_addr,
    input  logic  [SrcWordW-1:0] src_rdata,
    output logic                 release_valid,
    output slot_t                release_slot,

    // Lane 0 job
    input  logic                                job0_valid,
    output logic                                job0_ready,
    input  logic  [                 JobIdW-1:0] job0_id,
    input  tag_t                                job0_tag,
    input  logic  [                        1:0] job0_comp,
    input  logic  [                        3:0] job0_x4,
    input  logic  [                        3:0] job0_y4,
    input  logic  [                        2:0] job0_log2_size,
    input  mode_t                               job0_mode,
    input  qp_t                                 job0_qp,
    input  logic                                job0_chain,
    input  logic                                job0_scratch,
    input  logic                                job0_ctu,
    input  logic                                job0_loop,
    input  logic  [              LoopSlotW-1:0] job0_loop_slot,
    input  logic  [              LoopUnits-1:0] job0_avail,
    input  logic  [LoopUnits*(LoopSlotW+2)-1:0] job0_splice,
    input  logic  [        MaxRefs*SampleW-1:0] job0_refs,

    // Lane 1 job
    input  logic                                job1_valid,
    output logic                                job1_ready,
    input  logic  [                 JobIdW-1:0] job1_id,
    input  tag_t                                job1_tag,
    input  logic  [                        1:0] job1_comp,
    input  logic  [                        3:0] job1_x4,
    input  logic  [                        3:0] job1_y4,
    input  logic  [                        2:0] job1_log2_size,
    input  mode_t                               job1_mode,
    input  qp_t                                 job1_qp,
    input  logic                                job1_chain,
    input  logic                                job1_scratch,
    input  logic                                job1_ctu,
    input  logic                                job1_loop,
    input  logic  [              LoopSlotW-1:0] job1_loop_slot,
    input  logic  [              LoopUnits-1:0] job1_avail,
    input  logic  [LoopUnits*(LoopSlotW+2)-1:0] job1_splice,
    input  logic  [        MaxRefs*SampleW-1:0] job1_refs,

    // Lane 0 result
    output logic                  result0_valid,
    input  logic                  result0_ready,
    output logic [    JobIdW-1:0] result0_id,
    output logic [      SseW-1:0] result0_sse,
    output logic [     RateW-1:0] result0_rate,
    output logic                  result0_cbf,
    output logic [32*SampleW-1:0] result0_bottom,
    output logic [32*SampleW-1:0] result0_right,

    // Lane 1 result
    output logic                  result1_valid,
    input  logic                  result1_ready,
    output logic [    JobIdW-1:0] result1_id,
    output logic [      SseW-1:0] result1_sse,
    output logic [     RateW-1:0] result1_rate,
    output logic                  result1_cbf,
    output logic [32*SampleW-1:0] result1_bottom,
    output logic [32*SampleW-1:0] result1_right,

    // Lane 0 commit
    input  logic                 commit0_valid,
    output logic                 commit0_ready,
    input  logic                 commit0_from_loop,
    input  logic [LoopSlotW-1:0] commit0_loop_slot,
    input  logic                 commit0_scratch,
    input  logic [          1:0] commit0_comp,
    input  logic [          3:0] commit0_x4,
    input  logic [          3:0] commit0_y4,
    input  logic [          2:0] commit0_log2_size,
    input  logic                 commit0_fs_half,
    output logic                 commit0_done,

    // Lane 1 commit
    input  logic                 commit1_valid,
    output logic                 commit1_ready,
    input  logic                 commit1_from_loop,
    input  logic [LoopSlotW-1:0] commit1_loop_slot,
    input  logic                 commit1_scratch,
    input  logic [          1:0] commit1_comp,
    input  logic [          3:0] commit1_x4,
    input  logic [          3:0] commit1_y4,
    input  logic [          2:0] commit1_log2_size,
    input  logic                 commit1_fs_half,
    output logic                 commit1_done,

    // Final store writes
    output logic                 fs0_en,
    output logic                 fs0_half,
    output logic [  FsAddrW-1:0] fs0_addr,
    output logic [BlkReconW-1:0] fs0_recon,
    output logic [BlkLevelW-1:0] fs0_levels,
    output logic                 fs1_en,
    output logic                 fs1_half,
    output logic [  FsAddrW-1:0] fs1_addr,
    output logic [BlkReconW-1:0] fs1_recon,
    output logic [BlkLevelW-1:0] fs1_levels,

    // Lane timing for the measurements
    output int lane_first_beat,
    output int lane_latency_4x4
);

  tpz_cfg_if cfg ();
  tpz_desc_if ctu_in ();
  tpz_src_rd_if src_rd ();
  tpz_slot_if slot_free ();
  tpz_job_if job0 ();
  tpz_job_if job1 ();
  tpz_result_if result0 ();
  tpz_result_if result1 ();
  tpz_commit_if commit0 ();
  tpz_commit_if commit1 ();
  tpz_fs_wr_if fs_wr0 ();
  tpz_fs_wr_if fs_wr1 ();

  // Ring entries
  cfg_t entry;

  always_comb begin
    entry = '0;
    entry.pic_id = cfg_pic_id;
    entry.width = cfg_width;
    entry.height = cfg_height;
    entry.format = FmtP010;
    entry.bit_depth_10 = cfg_bit_depth_10;
    entry.bank = cfg_bank;
    entry.qp = cfg_qp;
    entry.cb_qp_offset = cfg_cb_qp_offset;
    entry.cr_qp_offset = cfg_cr_qp_offset;
    entry.depth_min = 3'd0;
    entry.depth_max = 3'd4;
    entry.strong_smooth = cfg_strong_smooth;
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

  // CTU start
  assign ctu_in.valid = ctu_valid;
  assign ctu_ready = ctu_in.ready;
  assign ctu_in.desc.tag = ctu_tag;
  assign ctu_in.desc.ctu_x = ctu_x;
  assign ctu_in.desc.ctu_y = ctu_y;
  assign ctu_in.desc.qp = ctu_qp;
  assign ctu_in.desc.first = ctu_first;
  assign ctu_in.desc.last = ctu_last;
  assign ctu_in.desc.slot = ctu_slot;

  // Source ring
  assign src_en = src_rd.en;
  assign src_slot = src_rd.slot;
  assign src_addr = src_rd.addr;
  assign src_rd.rdata = src_rdata;
  assign release_valid = slot_free.release_valid;
  assign release_slot = slot_free.release_slot;

  // Jobs
  assign job0.valid = job0_valid;
  assign job0_ready = job0.ready;
  assign job0.job.id = job0_id;
  assign job0.job.tag = job0_tag;
  assign job0.job.comp = comp_e'(job0_comp);
  assign job0.job.x4 = job0_x4;
  assign job0.job.y4 = job0_y4;
  assign job0.job.log2_size = job0_log2_size;
  assign job0.job.mode = job0_mode;
  assign job0.job.qp = job0_qp;
  assign job0.job.chain = job0_chain;
  assign job0.job.scratch = job0_scratch;
  assign job0.job.ctu = job0_ctu;
  assign job0.job.loop = job0_loop;
  assign job0.job.loop_slot = job0_loop_slot;
  assign job0.job.avail = job0_avail;
  assign job0.job.splice = job0_splice;
  assign job0.job.refs = job0_refs;

  assign job1.valid = job1_valid;
  assign job1_ready = job1.ready;
  assign job1.job.id = job1_id;
  assign job1.job.tag = job1_tag;
  assign job1.job.comp = comp_e'(job1_comp);
  assign job1.job.x4 = job1_x4;
  assign job1.job.y4 = job1_y4;
  assign job1.job.log2_size = job1_log2_size;
  assign job1.job.mode = job1_mode;
  assign job1.job.qp = job1_qp;
  assign job1.job.chain = job1_chain;
  assign job1.job.scratch = job1_scratch;
  assign job1.job.ctu = job1_ctu;
  assign job1.job.loop = job1_loop;
  assign job1.job.loop_slot = job1_loop_slot;
  assign job1.job.avail = job1_avail;
  assign job1.job.splice = job1_splice;
  assign job1.job.refs = job1_refs;

  // Results
  assign result0_valid = result0.valid;
  assign result0.ready = result0_ready;
  assign result0_id = result0.result.id;
  assign result0_sse = result0.result.sse;
  assign result0_rate = result0.result.rate;
  assign result0_cbf = result0.result.cbf;
  assign result0_bottom = result0.result.bottom;
  assign result0_right = result0.result.right;

  assign result1_valid = result1.valid;
  assign result1.ready = result1_ready;
  assign result1_id = result1.result.id;
  assign result1_sse = result1.result.sse;
  assign result1_rate = result1.result.rate;
  assign result1_cbf = result1.result.cbf;
  assign result1_bottom = result1.result.bottom;
  assign result1_right = result1.result.right;

  // Commits
  assign commit0.valid = commit0_valid;
  assign commit0_ready = commit0.ready;
  assign commit0.commit.from_loop = commit0_from_loop;
  assign commit0.commit.loop_slot = commit0_loop_slot;
  assign commit0.commit.scratch = commit0_scratch;
  assign commit0.commit.comp = comp_e'(commit0_comp);
  assign commit0.commit.x4 = commit0_x4;
  assign commit0.commit.y4 = commit0_y4;
  assign commit0.commit.log2_size = commit0_log2_size;
  assign commit0.commit.fs_half = commit0_fs_half;
  assign commit0_done = commit0.done;

  assign commit1.valid = commit1_valid;
  assign commit1_ready = commit1.ready;
  assign commit1.commit.from_loop = commit1_from_loop;
  assign commit1.commit.loop_slot = commit1_loop_slot;
  assign commit1.commit.scratch = commit1_scratch;
  assign commit1.commit.comp = comp_e'(commit1_comp);
  assign commit1.commit.x4 = commit1_x4;
  assign commit1.commit.y4 = commit1_y4;
  assign commit1.commit.log2_size = commit1_log2_size;
  assign commit1.commit.fs_half = commit1_fs_half;
  assign commit1_done = commit1.done;

  // Final store writes
  assign fs0_en = fs_wr0.en;
  assign fs0_half = fs_wr0.half;
  assign fs0_addr = fs_wr0.addr;
  assign fs0_recon = fs_wr0.recon;
  assign fs0_levels = fs_wr0.levels;
  assign fs1_en = fs_wr1.en;
  assign fs1_half = fs_wr1.half;
  assign fs1_addr = fs_wr1.addr;
  assign fs1_recon = fs_wr1.recon;
  assign fs1_levels = fs_wr1.levels;

  assign lane_first_beat = tpz_rdo_pkg::LaneFirstBeat;
  assign lane_latency_4x4 = tpz_rdo_pkg::LaneLatency4x4;

  tpz_rdo u_rdo (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.unit),
      .ctu_in   (ctu_in.sink),
      .src_rd   (src_rd.reader),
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

endmodule
