// Source fetch: reads each picture over AXI4 as row segments of two CTUs, fills one source
// slot and its downsampled companion per CTU, and hands the CTUs to tpz_pre in raster order.
// A segment table links the three stages that work on a segment at different times: the
// read planner, the read-data side with its two row lanes, and the descriptor output.
module tpz_fetch
  import tpz_pkg::*;
  import tpz_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [  3:0] arid,
    output logic [ 39:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic [  3:0] arcache,
    output logic [  2:0] arprot,
    output logic         arvalid,
    input  logic         arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Data returns in order on one ID, and read errors are not acted on in this build
    input  logic [  3:0] rid,
    input  logic [  1:0] rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [127:0] rdata,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready,

    tpz_cfg_if.unit    cfg,
    tpz_pic_if.sink    pic,
    tpz_desc_if.source ctu_out,
    tpz_ds_rd_if.ring  ds_rd,
    tpz_src_rd_if.ring rmd_rd,
    tpz_src_rd_if.ring rdo_rd,
    tpz_slot_if.sink   slot_free
);

  // Segment table
  seg_t seg_q[SegDepth];
  logic [SegPtrW-1:0] wr_ptr_q;
  logic [SegPtrW-1:0] rx_ptr_q;
  logic [SegPtrW-1:0] done_ptr_q;
  logic [SegPtrW-1:0] out_ptr_q;
  logic seg_push;
  seg_t seg_entry;
  seg_layout_t rx_seg;
  logic done_pair;
  logic [SegIdxW-1:0] out_idx;
  logic seg_data_done;
  logic seg_done;

  // Slots
  logic [NumSlots-1:0] free_q;
  logic [SlotW-1:0] free_count;
  slot_t free_first;
  slot_t free_second;

  // AXI
  logic arvalid_q;
  logic rready_rx;
  logic burst_done;

  // Row handoff and lanes
  logic hand_valid;
  logic hand_lane;
  row_kind_e hand_kind;
  logic [RowW-1:0] hand_row;
  logic hand_pad;
  logic hand_ctu_end;
  slot_t hand_slot;
  logic [RowSamples-1:0][SampleW-1:0] hand_data;
  logic [1:0] lane_busy_next;
  logic [1:0] lane_blocked;
  logic [1:0] lane_ctu_done;
  logic [1:0][1:0] lane_done_count_q;
  logic [1:0] lane_take;
  logic [1:0] src_we;
  slot_t [1:0] src_slot;
  logic [1:0][SrcAddrW-1:0] src_addr;
  logic [1:0][SrcWordW-1:0] src_wdata;
  logic [1:0] ds_we;
  logic [1:0][DsAddrW-1:0] ds_addr;
  logic [1:0][DsWordW-1:0] ds_wdata;

  // Descriptor output
  logic out_second_q;
  logic out_take;
  logic out_seg_end;

  // Fixed AR fields
  assign arid = '0;
  assign arsize = 3'd4;
  assign arburst = 2'd1;
  assign arcache = 4'b0011;
  assign arprot = '0;

  // Gate the AXI valid and ready with rst_n, so nothing is offered before reset has reached the flops
  assign arvalid = arvalid_q && rst_n;
  assign rready = rready_rx;
  assign burst_done = rvalid && rready_rx && rlast;

  // Free slots
  always_comb begin
    free_count  = '0;
    free_first  = '0;
    free_second = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (free_q[NumSlots-1-s]) begin
        free_second = free_first;
        free_first  = slot_t'(NumSlots - 1 - s);
      end
      free_count = free_count + SlotW'(free_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (seg_push && (seg_entry.layout.slot_a == slot_t'(s))) free_q[s] <= 1'b0;
        if (seg_push && seg_entry.layout.pair && (seg_entry.layout.slot_b == slot_t'(s)))
          free_q[s] <= 1'b0;
        if (slot_free.release_valid && (slot_free.release_slot == slot_t'(s))) free_q[s] <= 1'b1;
      end
    end
  end

  // Read planner
  tpz_fetch_ar u_ar (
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
      .arvalid    (arvalid_q),
      .arready    (arready),
      .burst_done (burst_done)
  );

  // Segment table pointers
  always_ff @(posedge clk) begin
    if (seg_push) seg_q[wr_ptr_q[SegIdxW-1:0]] <= seg_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      rx_ptr_q   <= '0;
      done_ptr_q <= '0;
      out_ptr_q  <= '0;
    end else begin
      if (seg_push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (seg_data_done) rx_ptr_q <= rx_ptr_q + 1'b1;
      if (seg_done) done_ptr_q <= done_ptr_q + 1'b1;
      if (out_take && out_seg_end) out_ptr_q <= out_ptr_q + 1'b1;
    end
  end

  assign rx_seg = seg_q[rx_ptr_q[SegIdxW-1:0]].layout;
  assign done_pair = seg_q[done_ptr_q[SegIdxW-1:0]].layout.pair;
  assign out_idx = out_ptr_q[SegIdxW-1:0];

  // Read data
  assign lane_blocked[0] = lane_busy_next[0] || (hand_valid && !hand_lane);
  assign lane_blocked[1] = lane_busy_next[1] || (hand_valid && hand_lane);

  tpz_fetch_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .seg_valid    (rx_ptr_q != wr_ptr_q),
      .seg          (rx_seg),
      .seg_data_done(seg_data_done),
      .rdata        (rdata),
      .rvalid       (rvalid),
      .rready       (rready_rx),
      .lane_blocked (lane_blocked),
      .hand_valid   (hand_valid),
      .hand_lane    (hand_lane),
      .hand_kind    (hand_kind),
      .hand_row     (hand_row),
      .hand_pad     (hand_pad),
      .hand_ctu_end (hand_ctu_end),
      .hand_slot    (hand_slot),
      .hand_data    (hand_data)
  );

  // Lane 0 writes the first CTU of a segment and lane 1 the second
  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_take[l] = hand_valid && ((l == 1) ? hand_lane : !hand_lane);

    tpz_fetch_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .load        (lane_take[l]),
        .load_kind   (hand_kind),
        .load_row    (hand_row),
        .load_pad    (hand_pad),
        .load_ctu_end(hand_ctu_end),
        .load_slot   (hand_slot),
        .load_data   (hand_data),
        .busy_next   (lane_busy_next[l]),
        .ctu_done    (lane_ctu_done[l]),
        .src_we      (src_we[l]),
        .src_slot    (src_slot[l]),
        .src_addr    (src_addr[l]),
        .src_wdata   (src_wdata[l]),
        .ds_we       (ds_we[l]),
        .ds_addr     (ds_addr[l]),
        .ds_wdata    (ds_wdata[l])
    );
  end

  tpz_fetch_ring u_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_we   (src_we),
      .src_slot (src_slot),
      .src_addr (src_addr),
      .src_wdata(src_wdata),
      .ds_we    (ds_we),
      .ds_addr  (ds_addr),
      .ds_wdata (ds_wdata),
      .ds_rd    (ds_rd),
      .rmd_rd   (rmd_rd),
      .rdo_rd   (rdo_rd)
  );

  // A segment is complete when the lanes of all its CTUs have written their last rows
  assign seg_done = (done_ptr_q != rx_ptr_q) && (lane_done_count_q[0] != '0) &&
      (!done_pair || (lane_done_count_q[1] != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_done_count_q <= '0;
    end else begin
      lane_done_count_q[0] <= lane_done_count_q[0] + 2'(lane_ctu_done[0]) - 2'(seg_done);
      lane_done_count_q[1] <= lane_done_count_q[1] + 2'(lane_ctu_done[1]) -
          2'(seg_done && done_pair);
    end
  end

  // Descriptors, one or two per segment
  assign out_seg_end = out_second_q || !seg_q[out_idx].layout.pair;
  assign out_take = ctu_out.valid && ctu_out.ready;
  assign ctu_out.valid = out_ptr_q != done_ptr_q;

  always_comb begin
    ctu_out.desc = '0;
    ctu_out.desc.tag = seg_q[out_idx].tag;
    ctu_out.desc.ctu_x = seg_q[out_idx].ctu_x + CtuXW'(out_second_q);
    ctu_out.desc.ctu_y = seg_q[out_idx].ctu_y;
    ctu_out.desc.qp = seg_q[out_idx].qp;
    ctu_out.desc.first = seg_q[out_idx].first && !out_second_q;
    ctu_out.desc.last = seg_q[out_idx].last && out_seg_end;
    ctu_out.desc.slot = out_second_q ? seg_q[out_idx].layout.slot_b : seg_q[out_idx].layout.slot_a;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_second_q <= 1'b0;
    end else if (out_take) begin
      out_second_q <= !out_seg_end;
    end
  end

endmodule
