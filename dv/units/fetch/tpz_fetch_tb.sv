// tpz_fetch with its interfaces brought out to flat ports for the C++ testbench
module tpz_fetch_tb
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Ring entry write
    input logic                       cfg_write,
    input tag_t                       cfg_tag,
    input logic        [PicIdW-1:0]   cfg_pic_id,
    input logic        [WidthW-1:0]   cfg_width,
    input logic        [HeightW-1:0]  cfg_height,
    input logic                       cfg_planar8,
    input logic                       cfg_bit_depth_10,
    input logic                       cfg_bank,
    input qp_t                        cfg_qp,
    input logic signed [         4:0] cfg_cb_qp_offset,
    input logic signed [         4:0] cfg_cr_qp_offset,
    input logic        [        39:0] cfg_base_y,
    input logic        [        39:0] cfg_base_cb,
    input logic        [        39:0] cfg_base_cr,
    input logic        [        15:0] cfg_stride_y,
    input logic        [        15:0] cfg_stride_c,

    // Next picture
    input  logic pic_valid,
    input  tag_t pic_tag,
    output logic pic_ready,

    // CTU descriptors
    output logic                desc_valid,
    input  logic                desc_ready,
    output tag_t                desc_tag,
    output logic [ CtuXW-1:0]   desc_ctu_x,
    output logic [ CtuYW-1:0]   desc_ctu_y,
    output qp_t                 desc_qp,
    output logic                desc_first,
    output logic                desc_last,
    output slot_t               desc_slot,

    // Companion and slot reads
    input  logic                ds_en,
    input  slot_t               ds_slot,
    input  logic [ DsAddrW-1:0] ds_addr,
    output logic [ DsWordW-1:0] ds_rdata,
    input  logic                rmd_en,
    input  slot_t               rmd_slot,
    input  logic [SrcAddrW-1:0] rmd_addr,
    output logic [SrcWordW-1:0] rmd_rdata,
    input  logic                rdo_en,
    input  slot_t               rdo_slot,
    input  logic [SrcAddrW-1:0] rdo_addr,
    output logic [SrcWordW-1:0] rdo_rdata,

    // Slot return
    input logic  release_valid,
    input slot_t release_slot
);

  tpz_cfg_if cfg ();
  tpz_pic_if pic ();
  tpz_desc_if ctu_out ();
  tpz_ds_rd_if ds_rd ();
  tpz_src_rd_if rmd_rd ();
  tpz_src_rd_if rdo_rd ();
  tpz_slot_if slot_free ();

  // Ring entries
  cfg_t entry;

  always_comb begin
    entry = '0;
    entry.pic_id = cfg_pic_id;
    entry.width = cfg_width;
    entry.height = cfg_height;
    entry.format = cfg_planar8 ? FmtPlanar8 : FmtP010;
    entry.bit_depth_10 = cfg_bit_depth_10;
    entry.bank = cfg_bank;
    entry.qp = cfg_qp;
    entry.cb_qp_offset = cfg_cb_qp_offset;
    entry.cr_qp_offset = cfg_cr_qp_offset;
    entry.base_y = cfg_base_y;
    entry.base_cb = cfg_base_cb;
    entry.base_cr = cfg_base_cr;
    entry.stride_y = cfg_stride_y;
    entry.stride_c = cfg_stride_c;
  end

  for (genvar i = 0; i < RingDepth; i++) begin : g_ring
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cfg.ring[i] <= '0;
      end else if (cfg_write && cfg_tag == tag_t'(i)) begin
        cfg.ring[i] <= entry;
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_tables
    assign cfg.tables[b] = '0;
  end

  // Handshakes
  assign pic.valid = pic_valid;
  assign pic.tag = pic_tag;
  assign pic_ready = pic.ready;

  assign desc_valid = ctu_out.valid;
  assign ctu_out.ready = desc_ready;
  assign desc_tag = ctu_out.desc.tag;
  assign desc_ctu_x = ctu_out.desc.ctu_x;
  assign desc_ctu_y = ctu_out.desc.ctu_y;
  assign desc_qp = ctu_out.desc.qp;
  assign desc_first = ctu_out.desc.first;
  assign desc_last = ctu_out.desc.last;
  assign desc_slot = ctu_out.desc.slot;

  assign ds_rd.en = ds_en;
  assign ds_rd.slot = ds_slot;
  assign ds_rd.addr = ds_addr;
  assign ds_rdata = ds_rd.rdata;
  assign rmd_rd.en = rmd_en;
  assign rmd_rd.slot = rmd_slot;
  assign rmd_rd.addr = rmd_addr;
  assign rmd_rdata = rmd_rd.rdata;
  assign rdo_rd.en = rdo_en;
  assign rdo_rd.slot = rdo_slot;
  assign rdo_rd.addr = rdo_addr;
  assign rdo_rdata = rdo_rd.rdata;

  assign slot_free.release_valid = release_valid;
  assign slot_free.release_slot = release_slot;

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
      .ctu_out  (ctu_out.source),
      .ds_rd    (ds_rd.ring),
      .rmd_rd   (rmd_rd.ring),
      .rdo_rd   (rdo_rd.ring),
      .slot_free(slot_free.sink)
  );

endmodule
