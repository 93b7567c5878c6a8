// Assertions for tpz_fetch
module tpz_fetch_chk
  import tpz_pkg::*;
  import tpz_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AxiAddrW-1:0] araddr,
    input logic [         7:0] arlen,
    input logic                arvalid,
    input logic                arready,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready,

    input logic      pic_valid,
    input logic      pic_ready,
    input logic      out_valid,
    input logic      out_ready,
    input ctu_desc_t out_desc,
    input logic      release_valid,
    input slot_t     release_slot,

    input logic  ds_en,
    input slot_t ds_slot,
    input logic  rmd_en,
    input slot_t rmd_slot,
    input logic  rdo_en,
    input slot_t rdo_slot,

    input logic  [         1:0]      src_we,
    input slot_t [         1:0]      src_slot,
    input logic  [         1:0]      ds_we,
    input logic  [         1:0]      lane_take,
    input logic  [         1:0]      lane_busy_next,
    input logic  [         1:0][1:0] lane_done_count,
    input logic  [NumSlots-1:0]      free_slots,

    input logic [SegPtrW-1:0] wr_ptr,
    input logic [SegPtrW-1:0] rx_ptr,
    input logic [SegPtrW-1:0] done_ptr,
    input logic [SegPtrW-1:0] out_ptr,
    input logic               seg_push,
    input logic               seg_data_done,
    input logic               seg_done,
    input logic               out_seg_end,
    // Only the position, QP and layout fields feed cover points
    /* verilator lint_off UNUSEDSIGNAL */
    input seg_t               seg_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   ar_load,
    input logic                   ar_chunk_end,
    input logic [BurstBeatsW-1:0] ar_burst_beats,
    input logic [  RowBeatsW-1:0] ar_row_beats
);

  localparam int unsigned CountW = 5;

  logic ar_take;
  logic r_take;
  logic out_take;
  logic [CountW-1:0] outstanding_q;
  logic [MaxOutstanding-1:0][7:0] len_fifo_q;
  logic [SegIdxW-1:0] len_head_q;
  logic [SegIdxW-1:0] len_tail_q;
  logic [8:0] beat_q;
  logic [NumSlots-1:0] handed_q;
  logic [NumSlots-1:0] writing;
  logic seen_desc_q;
  tag_t prev_tag_q;
  logic [CtuXW-1:0] prev_x_q;
  logic [CtuYW-1:0] prev_y_q;
  logic prev_last_q;
  logic [12:0] burst_end;

  assign ar_take = arvalid && arready;
  assign r_take = rvalid && rready;
  assign out_take = out_valid && out_ready;
  assign burst_end = {1'b0, araddr[11:0]} + {1'b0, arlen, 4'd0} + 13'd16;

  // Bursts in flight, and the beat count of the oldest one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      len_head_q <= '0;
      len_tail_q <= '0;
      beat_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountW'(ar_take) - CountW'(r_take && rlast);
      if (ar_take) begin
        len_fifo_q[len_tail_q] <= arlen;
        len_tail_q <= len_tail_q + 1'b1;
      end
      if (r_take) begin
        beat_q <= rlast ? '0 : beat_q + 1'b1;
        if (rlast) len_head_q <= len_head_q + 1'b1;
      end
    end
  end

  // Slots handed to pre and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (out_take && (out_desc.slot == slot_t'(s))) handed_q[s] <= 1'b1;
        if (release_valid && (release_slot == slot_t'(s))) handed_q[s] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      writing[s] = (src_we[0] && (src_slot[0] == slot_t'(s))) ||
          (src_we[1] && (src_slot[1] == slot_t'(s)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_desc_q <= 1'b0;
    end else if (out_take) begin
      seen_desc_q <= 1'b1;
      prev_tag_q <= out_desc.tag;
      prev_x_q <= out_desc.ctu_x;
      prev_y_q <= out_desc.ctu_y;
      prev_last_q <= out_desc.last;
    end
  end

  // AXI read address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));
  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(arvalid));
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[3:0] == '0);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> burst_end <= 13'd4096);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= CountW'(MaxOutstanding));
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !rready);

  // AXI read data channel
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rready));
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> outstanding_q != '0);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take |-> rlast == (beat_q == {1'b0, len_fifo_q[len_head_q]}));

  // Picture and descriptor handshakes
  a_pic_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pic_ready |-> pic_valid);
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_desc
  ));
  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_desc.first == ((out_desc.ctu_x == '0) && (out_desc.ctu_y == '0)));
  a_out_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && seen_desc_q && prev_last_q |-> out_desc.first);
  a_out_raster :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && seen_desc_q && !prev_last_q |-> !out_desc.first &&
      (out_desc.tag == prev_tag_q) &&
      (((out_desc.ctu_x == prev_x_q + 1'b1) && (out_desc.ctu_y == prev_y_q)) ||
      ((out_desc.ctu_x == '0) && (out_desc.ctu_y == prev_y_q + 1'b1))));
  a_out_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !free_slots[out_desc.slot] && !handed_q[out_desc.slot]);

  // Slot ownership
  a_release_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_slot < slot_t'(NumSlots));
  a_release_handed :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> handed_q[release_slot]);
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (writing & (free_slots | handed_q)) == '0);
  a_lane_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_we[0] && src_we[1] |-> src_slot[0] != src_slot[1]);
  a_companion_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (ds_we & ~src_we) == '0);
  a_rmd_handed :
  assert property (@(posedge clk) disable iff (!rst_n) rmd_en |-> handed_q[rmd_slot]);
  a_rdo_handed :
  assert property (@(posedge clk) disable iff (!rst_n) rdo_en |-> handed_q[rdo_slot]);
  a_ds_handed :
  assert property (@(posedge clk) disable iff (!rst_n) ds_en |-> handed_q[ds_slot]);

  // One access per slot RAM and per companion RAM in every cycle
  for (genvar s = 0; s < NumSlots; s++) begin : g_port
    a_one_src_access :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {writing[s], rmd_en && (rmd_slot == slot_t'(s)), rdo_en && (rdo_slot == slot_t'(s))}
    ) <= 1);
    a_one_ds_access :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {ds_we[0] && (src_slot[0] == slot_t'(s)),
                    ds_we[1] && (src_slot[1] == slot_t'(s)),
                    ds_en && (ds_slot == slot_t'(s))}
    ) <= 1);
  end

  // Lanes take a row only when idle
  a_lane0_free :
  assert property (@(posedge clk) disable iff (!rst_n) lane_take[0] |-> !lane_busy_next[0]);
  a_lane1_free :
  assert property (@(posedge clk) disable iff (!rst_n) lane_take[1] |-> !lane_busy_next[1]);

  // Segment table: written, read back and released in order, never more than the slots
  a_seg_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr - out_ptr) <= SegPtrW'(NumSlots));
  a_seg_rx_order :
  assert property (@(posedge clk) disable iff (!rst_n) seg_data_done |-> rx_ptr != wr_ptr);
  a_seg_done_order :
  assert property (@(posedge clk) disable iff (!rst_n) seg_done |-> done_ptr != rx_ptr);
  a_seg_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && out_seg_end |-> out_ptr != done_ptr);
  a_lane_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_done_count[0] != 2'd3) && (lane_done_count[1] != 2'd3));
  a_seg_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_push |-> (wr_ptr - out_ptr) < SegPtrW'(NumSlots));

  // Cover points
  c_eight_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding_q == CountW'(MaxOutstanding));
  c_split_at_4k :
  cover property (@(posedge clk) disable iff (!rst_n) ar_load && !ar_chunk_end);
  c_merged_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_load && ar_burst_beats > BurstBeatsW'(ar_row_beats));
  c_rready_low :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);
  c_right_edge_ctu :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && seg_entry.layout.width_code != FullCode);
  c_bottom_edge_ctu :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && seg_entry.layout.height_code != FullCode);
  c_one_ctu_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && !seg_entry.layout.pair && seg_entry.ctu_x == '0);
  c_p010_8bit :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && seg_entry.layout.format == FmtP010 && !seg_entry.layout.bit_depth_10);
  c_p010_10bit :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && seg_entry.layout.format == FmtP010 && seg_entry.layout.bit_depth_10);
  c_planar8_8bit :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && seg_entry.layout.format == FmtPlanar8 && !seg_entry.layout.bit_depth_10);
  c_planar8_10bit :
  cover property (@(posedge clk) disable iff (!rst_n)
      seg_push && seg_entry.layout.format == FmtPlanar8 && seg_entry.layout.bit_depth_10);
  c_qp_zero :
  cover property (@(posedge clk) disable iff (!rst_n) seg_push && seg_entry.qp == '0);
  c_qp_max :
  cover property (@(posedge clk) disable iff (!rst_n) seg_push && seg_entry.qp == QpW'(MaxQp));
  c_slots_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) free_slots == '0);
  c_desc_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
