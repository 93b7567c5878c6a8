// Assertions for tpz_ctl
module tpz_ctl_chk
  import tpz_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned LiveCountW = $clog2(RingDepth + 1),
    localparam int unsigned IrqW = 3,
    localparam int unsigned QueuePtrW = $clog2(QueueDepth)
) (
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    input logic pic_valid,
    input logic pic_ready,
    input tag_t pic_tag,
    input logic done_valid,
    input tag_t done_tag,

    input logic [  RingDepth-1:0] queued,
    input logic [  RingDepth-1:0] in_flight,
    input logic [QueueCountW-1:0] queue_count,
    input logic [ LiveCountW-1:0] live_count,
    input logic                   push_request,
    input logic                   push_accept,
    input logic                   push_refuse,
    input tag_t                   free_tag,
    input logic                   released,
    input logic [       IrqW-1:0] irq_status,
    input logic [       IrqW-1:0] irq_enable,
    input logic [            2:0] push_error,
    input tag_t                   ring_queue  [QueueDepth],
    input logic [  QueuePtrW-1:0] ring_head
);

  localparam int unsigned IrqPicDone = 0;

  logic [RingDepth-1:0] live;
  logic [RingDepth-1:0] below_free;
  logic [QueueCountW-1:0] queued_count;
  logic commit;

  logic prior_rst_n;
  logic prior_setup;
  logic prior_stall;
  logic prior_push_accept;
  logic prior_released;
  logic prior_pwrite;
  logic [11:0] prior_paddr;
  logic [31:0] prior_pwdata;
  logic [3:0] prior_pstrb;
  tag_t prior_pic_tag;
  logic [LiveCountW-1:0] prior_live_count;

  assign live   = queued | in_flight;
  assign commit = pic_valid && pic_ready;

  always_comb begin
    queued_count = '0;
    for (int unsigned e = 0; e < RingDepth; e++) queued_count += QueueCountW'(queued[e]);
  end

  always_comb begin
    for (int unsigned e = 0; e < RingDepth; e++) below_free[e] = e < free_tag;
  end

  // Previous cycle
  always_ff @(posedge clk) begin
    prior_rst_n <= rst_n;
    prior_setup <= psel && !penable;
    prior_stall <= pic_valid && !pic_ready;
    prior_push_accept <= push_accept;
    prior_released <= released;
    prior_pwrite <= pwrite;
    prior_paddr <= paddr;
    prior_pwdata <= pwdata;
    prior_pstrb <= pstrb;
    prior_pic_tag <= pic_tag;
    prior_live_count <= live_count;
  end

  // Tags in push order, to check that fetch always gets the oldest
  tag_t push_order[QueueDepth];
  logic [QueueCountW-1:0] order_count;
  // The top bit of order_tail is set only for a full queue, which never takes a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QueueCountW-1:0] order_tail;
  /* verilator lint_on UNUSEDSIGNAL */

  assign order_tail = order_count - QueueCountW'(commit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count <= '0;
    end else begin
      if (commit) begin
        for (int unsigned i = 0; i + 1 < QueueDepth; i++) push_order[i] <= push_order[i+1];
      end
      if (push_accept) push_order[order_tail[QueueCountW-2:0]] <= free_tag;
      order_count <= order_count + QueueCountW'(push_accept) - QueueCountW'(commit);
    end
  end

  // APB manager
  apb_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable) || prior_setup);

  // Data and strobes hold in writes only, because APB4 leaves pwdata undriven in a read
  apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable) || (paddr == prior_paddr && pwrite == prior_pwrite
      && (!pwrite || (pwdata == prior_pwdata && pstrb == prior_pstrb))));

  // APB subordinate
  pready_follows_reset :
  assert property (@(posedge clk) pready == rst_n);

  pslverr_in_access :
  assert property (@(posedge clk) !pslverr || (psel && penable && rst_n));

  prdata_zero_on_error :
  assert property (@(posedge clk) !pslverr || prdata == '0);

  // Picture handshake
  pic_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(prior_rst_n && prior_stall) || pic_valid);

  pic_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(prior_rst_n && prior_stall) || pic_tag == prior_pic_tag);

  commit_of_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pic_valid || (pic_tag < TagW'(RingDepth) && queued[pic_tag]));

  commit_of_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pic_valid || (order_count != '0 && pic_tag == push_order[0]));

  release_of_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done_valid || (done_tag < TagW'(RingDepth) && in_flight[done_tag]));

  // Queue
  queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QueueCountW'(QueueDepth));

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !push_accept || queue_count < QueueCountW'(QueueDepth));

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !commit || queue_count != '0);

  queue_valid_when_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      pic_valid == (queue_count != '0 && $countones(
      in_flight
  ) < RingDepth - QueueDepth));

  queue_matches_entries :
  assert property (@(posedge clk) disable iff (!rst_n) queued_count == queue_count);

  // Ring
  entry_single_state :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & in_flight) == '0);

  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !push_accept || (free_tag < TagW'(RingDepth) && !live[free_tag]));

  alloc_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !push_accept || (live & below_free) == below_free);

  push_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_accept || push_refuse) == push_request && !(push_accept && push_refuse));

  live_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_rst_n || live_count == prior_live_count
      + LiveCountW'(prior_push_accept) - LiveCountW'(prior_released));

  // Interrupts
  irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prior_rst_n || irq == |(irq_status & irq_enable));

  pic_done_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(prior_rst_n && prior_released) || irq_status[IrqPicDone]);

  // Push rule model
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrPicId = 12'h040;
  localparam logic [11:0] AddrPicSize = 12'h044;
  localparam logic [11:0] AddrPicFormat = 12'h048;
  localparam logic [11:0] AddrPicQp = 12'h04C;
  localparam logic [11:0] AddrBaseYLo = 12'h050;
  localparam logic [11:0] AddrBaseCbLo = 12'h058;
  localparam logic [11:0] AddrBaseCrLo = 12'h060;
  localparam logic [11:0] AddrStride = 12'h068;
  localparam logic [11:0] AddrPicSearch = 12'h06C;
  localparam logic [11:0] AddrPicRmdCap = 12'h070;
  localparam logic [11:0] AddrPicRdoCount = 12'h074;
  localparam logic [11:0] AddrPicGuard = 12'h078;
  localparam int unsigned AlignW = 6;
  localparam int signed MaxOffset = 12;

  logic access;
  logic [11:0] word;
  logic [31:0] strobe_mask;
  logic [31:0] written;
  logic [31:0] old_word;
  logic [31:0] new_word;
  logic push;
  logic status_clear;

  logic [PicIdW-1:0] model_pic_id;
  logic [WidthW-1:0] model_width;
  logic [HeightW-1:0] model_height;
  src_format_e model_format;
  qp_t model_qp;
  logic signed [4:0] model_cb_offset;
  logic signed [4:0] model_cr_offset;
  logic [AlignW-1:0] model_base_y;
  logic [AlignW-1:0] model_base_cb;
  logic [AlignW-1:0] model_base_cr;
  logic [15:0] model_stride_y;
  logic [15:0] model_stride_c;
  logic [2:0] model_depth_min;
  logic [2:0] model_depth_max;
  logic model_tu_split;
  logic model_strong_smooth;
  logic model_rough_split;
  logic [3:0] model_split_margin;
  logic [31:0] model_search;
  logic [4:0][3:0] model_rmd_cap;
  logic [4:0][1:0] model_rdo_count;
  logic [15:0] model_guard_split;
  logic [15:0] model_guard_fallback;
  logic [PicIdW-1:0] entry_id[RingDepth];
  logic [RingDepth-1:0] entry_used;
  logic [RingDepth-1:0] entry_reused;

  logic id_taken;
  logic geometry_bad;
  logic search_bad;
  logic layout_bad;
  logic [16:0] luma_bytes;
  logic [16:0] chroma_bytes;
  logic [2:0] reason;
  logic [2:0] last_reason;

  assign access = rst_n && psel && penable;
  assign word   = {paddr[11:2], 2'b00};

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) strobe_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  always_comb begin
    case (word)
      AddrPicId: old_word = 32'(model_pic_id);
      AddrPicSize: old_word = {4'd0, model_height, 3'd0, model_width};
      AddrPicFormat: old_word = 32'(model_format);
      AddrPicQp: old_word = {11'd0, model_cr_offset, 3'd0, model_cb_offset, 2'd0, model_qp};
      AddrBaseYLo: old_word = 32'(model_base_y);
      AddrBaseCbLo: old_word = 32'(model_base_cb);
      AddrBaseCrLo: old_word = 32'(model_base_cr);
      AddrStride: old_word = {model_stride_c, model_stride_y};
      AddrPicSearch: old_word = model_search;
      AddrPicRmdCap: old_word = {12'd0, model_rmd_cap};
      AddrPicRdoCount: old_word = {22'd0, model_rdo_count};
      AddrPicGuard: old_word = {model_guard_fallback, model_guard_split};
      default: old_word = '0;
    endcase
  end

  assign written = (access && pwrite) ? pwdata & strobe_mask : '0;
  assign new_word = (old_word & ~strobe_mask) | written;
  assign push = access && pwrite && word == AddrCtrl && written[0];
  assign status_clear = access && pwrite && word == AddrIrqStatus;

  // PIC_SEARCH as firmware reads it back
  assign model_search = {
    16'd0,
    model_split_margin,
    1'b0,
    model_rough_split,
    model_strong_smooth,
    model_tu_split,
    1'b0,
    model_depth_max,
    1'b0,
    model_depth_min
  };

  // Only the fields that the push checks read are kept, and PIC_SEARCH whole
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_pic_id <= '0;
      model_width <= '0;
      model_height <= '0;
      model_format <= FmtP010;
      model_qp <= '0;
      model_cb_offset <= '0;
      model_cr_offset <= '0;
      model_base_y <= '0;
      model_base_cb <= '0;
      model_base_cr <= '0;
      model_stride_y <= '0;
      model_stride_c <= '0;
      model_depth_min <= 3'd0;
      model_depth_max <= 3'd4;
      model_tu_split <= 1'b1;
      model_strong_smooth <= 1'b0;
      model_rough_split <= 1'b1;
      model_split_margin <= 4'd3;
      model_rmd_cap <= 20'hAAAAA;
      model_rdo_count <= 10'h2FE;
      model_guard_split <= 16'd2600;
      model_guard_fallback <= 16'd2600;
    end else if (access && pwrite) begin
      case (word)
        AddrPicId: model_pic_id <= new_word[PicIdW-1:0];
        AddrPicSize: begin
          model_width  <= new_word[WidthW-1:0];
          model_height <= new_word[16+:HeightW];
        end
        AddrPicFormat: model_format <= src_format_e'(new_word[0]);
        AddrPicQp: begin
          model_qp <= new_word[QpW-1:0];
          model_cb_offset <= new_word[12:8];
          model_cr_offset <= new_word[20:16];
        end
        AddrBaseYLo: model_base_y <= new_word[AlignW-1:0];
        AddrBaseCbLo: model_base_cb <= new_word[AlignW-1:0];
        AddrBaseCrLo: model_base_cr <= new_word[AlignW-1:0];
        AddrStride: begin
          model_stride_y <= new_word[15:0];
          model_stride_c <= new_word[31:16];
        end
        AddrPicSearch: begin
          model_depth_min <= new_word[2:0];
          model_depth_max <= new_word[6:4];
          model_tu_split <= new_word[8];
          model_strong_smooth <= new_word[9];
          model_rough_split <= new_word[10];
          model_split_margin <= new_word[15:12];
        end
        AddrPicRmdCap: model_rmd_cap <= new_word[19:0];
        AddrPicRdoCount: model_rdo_count <= new_word[9:0];
        AddrPicGuard: begin
          model_guard_split <= new_word[15:0];
          model_guard_fallback <= new_word[31:16];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_used   <= '0;
      entry_reused <= '0;
    end else if (push_accept) begin
      entry_id[free_tag] <= model_pic_id;
      entry_used[free_tag] <= 1'b1;
      entry_reused[free_tag] <= entry_used[free_tag];
    end
  end

  always_comb begin
    id_taken = 1'b0;
    for (int unsigned e = 0; e < RingDepth; e++) begin
      if (live[e] && entry_id[e] == model_pic_id) id_taken = 1'b1;
    end
  end

  assign geometry_bad = model_width < WidthW'(MinWidth) || model_width > WidthW'(MaxWidth)
      || model_width[2:0] != '0 || model_height < HeightW'(MinHeight)
      || model_height > HeightW'(MaxHeight) || model_height[2:0] != '0
      || model_qp > QpW'(MaxQp)
      || int'(model_cb_offset) < -MaxOffset || int'(model_cb_offset) > MaxOffset
      || int'(model_cr_offset) < -MaxOffset || int'(model_cr_offset) > MaxOffset
      || search_bad;

  // Search settings in range
  always_comb begin
    search_bad = model_depth_min > model_depth_max || model_depth_max > 3'd4
        || model_guard_split > model_guard_fallback
        || model_guard_fallback < (model_depth_min == 3'd4 ? 16'd3080 : 16'd2184);
    for (int unsigned d = 0; d < 5; d++) begin
      if (model_rmd_cap[d] == 4'd0 || model_rmd_cap[d] > 4'd10) search_bad = 1'b1;
      if (model_rdo_count[d] == 2'd0) search_bad = 1'b1;
      if ((d == 0 || d == 4) && model_rdo_count[d] == 2'd3) search_bad = 1'b1;
    end
  end

  assign luma_bytes = model_format == FmtP010 ? {3'd0, model_width, 1'b0} : {4'd0, model_width};
  assign chroma_bytes = model_format == FmtP010 ? {3'd0, model_width, 1'b0}
      : {5'd0, model_width[WidthW-1:1]};

  assign layout_bad = model_base_y != '0 || model_base_cb != '0 || model_base_cr != '0
      || model_stride_y[AlignW-1:0] != '0 || model_stride_c[AlignW-1:0] != '0
      || 17'(model_stride_y) < luma_bytes || 17'(model_stride_c) < chroma_bytes;

  // Several reasons report the lowest, and a full ring counts as a full queue
  always_comb begin
    if (order_count == QueueCountW'(QueueDepth) || live == '1) reason = 3'd1;
    else if (id_taken) reason = 3'd2;
    else if (geometry_bad) reason = 3'd3;
    else if (layout_bad) reason = 3'd4;
    else reason = 3'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_reason <= '0;
    else if (push && reason != '0) last_reason <= reason;
  end

  pic_search_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && !pwrite && word == AddrPicSearch) || prdata == model_search);

  push_request_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) push_request == push);

  push_accepted_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !push || push_accept == (reason == '0));

  push_refusal_reported :
  assert property (@(posedge clk) disable iff (!rst_n) !push || pslverr == (reason != '0));

  push_error_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) push_error == last_reason);

  // Tag queue order
  for (genvar i = 0; i < QueueDepth; i++) begin : g_queue_order
    logic [QueuePtrW-1:0] position;

    assign position = ring_head + QueuePtrW'(i);

    queue_in_push_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_count <= QueueCountW'(i) || ring_queue[position] == push_order[i]);
  end

  // Cover points
  c_refused_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) push && reason == 3'd1);

  c_refused_id_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) push && reason == 3'd2);

  c_refused_geometry :
  cover property (@(posedge clk) disable iff (!rst_n) push && reason == 3'd3);

  c_refused_layout :
  cover property (@(posedge clk) disable iff (!rst_n) push && reason == 3'd4);

  c_queue_of_four :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == QueueCountW'(QueueDepth));

  c_push_with_release :
  cover property (@(posedge clk) disable iff (!rst_n) push && released);

  c_unmapped_access :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && !push);

  c_clear_meets_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      status_clear && written[IrqPicDone] && released);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) live == '1);

  c_every_entry_reused :
  cover property (@(posedge clk) disable iff (!rst_n) entry_reused == '1);

  // Unknown values
  // Yosys proofs are two-valued and reject $isunknown, so formal builds skip these.
`ifndef FORMAL
  logic outputs_unknown;
  logic prdata_unknown;
  logic pic_tag_unknown;
  logic done_unknown;

  assign outputs_unknown = $isunknown({pready, pslverr, irq, pic_valid});
  assign prdata_unknown = $isunknown(prdata);
  assign pic_tag_unknown = $isunknown(pic_tag);
  assign done_unknown = $isunknown(done_valid);

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !outputs_unknown);

  prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable && !pwrite) || !prdata_unknown);

  pic_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) !pic_valid || !pic_tag_unknown);

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !done_unknown);
`endif

endmodule
