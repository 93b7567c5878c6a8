// Proof wrapper for the AXI read address side of tpz_fetch (the read planner).
// Every ring entry shows the same free configuration, which only has to pass the PUSH
// checks, and the subordinate completes bursts at any time after it has taken them.
module tpz_fetch_ar_formal
  import tpz_pkg::*;
  import tpz_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_t              picture,
    input logic              pic_valid,
    input tag_t              pic_tag,
    input logic [SlotW-1:0]  free_count,
    input slot_t             free_first,
    input slot_t             free_second,
    input logic              arready,
    input logic              burst_done
);

  localparam int unsigned OpenW = 5;

  logic seg_push;
  seg_t seg_entry;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic arvalid;

  tpz_cfg_if cfg ();
  tpz_pic_if pic ();

  always_comb begin
    for (int unsigned e = 0; e < RingDepth; e++) cfg.ring[e] = picture;
  end

  assign pic.valid = pic_valid;
  assign pic.tag = pic_tag;

  tpz_fetch_ar dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .pic        (pic),
      .free_count (free_count),
      .free_first (free_first),
      .free_second(free_second),
      .seg_push   (seg_push),
      .seg_entry  (seg_entry),
      .araddr     (araddr),
      .arlen      (arlen),
      .arvalid    (arvalid),
      .arready    (arready),
      .burst_done (burst_done)
  );

`ifdef FORMAL
  logic started = 1'b0;
  logic prior_stall;
  logic [AxiAddrW-1:0] prior_araddr;
  logic [7:0] prior_arlen;
  logic prior_pic_wait;
  tag_t prior_pic_tag;
  logic [OpenW-1:0] open_bursts;
  logic [12:0] burst_end;
  logic [13:0] row_bytes;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    prior_stall <= rst_n && arvalid && !arready;
    prior_araddr <= araddr;
    prior_arlen <= arlen;
    prior_pic_wait <= rst_n && pic_valid && !pic.ready;
    prior_pic_tag <= pic_tag;
  end

  // Bursts taken by the subordinate and not yet completed
  always_ff @(posedge clk) begin
    if (!rst_n) open_bursts <= '0;
    else open_bursts <= open_bursts + OpenW'(arvalid && arready) - OpenW'(burst_done);
  end

  assign row_bytes = picture.format == FmtP010 ? {picture.width, 1'b0} : {1'b0, picture.width};

  // Environment
  always_comb begin
    if (!started) assume (!rst_n);
    assume (free_count <= SlotW'(NumSlots));
    if (rst_n && burst_done) assume (open_bursts != '0);
    if (started && prior_pic_wait) assume (pic_valid && pic_tag == prior_pic_tag);
    if (pic_valid) begin
      assume (pic_tag < TagW'(RingDepth));
      assume (picture.width >= 13'd64 && picture.width <= 13'd4096 && picture.width[2:0] == '0);
      assume (picture.height >= 12'd64 && picture.height <= 12'd2160 && picture.height[2:0] == '0);
      assume (picture.base_y[5:0] == '0 && picture.base_cb[5:0] == '0);
      assume (picture.base_cr[5:0] == '0);
      assume (picture.stride_y[5:0] == '0 && picture.stride_c[5:0] == '0);
      assume (14'(picture.stride_y) >= row_bytes);
      if (picture.format == FmtP010) assume (14'(picture.stride_c) >= row_bytes);
      else assume (14'(picture.stride_c) >= 14'(picture.width[WidthW-1:1]));
    end
  end

  // Properties
  assign burst_end = {1'b0, araddr[11:0]} + {1'b0, arlen, 4'd0} + 13'd16;

  always_comb begin
    if (started && rst_n) begin
      assert (open_bursts + OpenW'(arvalid) <= OpenW'(MaxOutstanding));
      if (arvalid) assert (araddr[3:0] == '0 && burst_end <= 13'd4096);
      if (prior_stall) assert (arvalid && araddr == prior_araddr && arlen == prior_arlen);
    end
  end
`endif

endmodule
