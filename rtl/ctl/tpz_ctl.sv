// APB register file of Tupiza-IMD and the owner of the picture queue.
// Firmware fills the shadow set and writes CTRL.PUSH, which is checked against
// the queue, the live picture IDs and the legal ranges before the shadow is
// copied into the lowest free ring entry. Accesses complete in their access
// phase without wait states, and every check sees the state before the cycle.
module tpz_ctl
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    // Byte offsets within a word select the same register
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    tpz_cfg_if.ctl    cfg,
    tpz_pic_if.source pic,
    tpz_done_if.sink  pic_done
);

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrPushError = 12'h018;
  localparam logic [11:0] AddrDoneId = 12'h01C;
  localparam logic [11:0] AddrPicId = 12'h040;
  localparam logic [11:0] AddrPicSize = 12'h044;
  localparam logic [11:0] AddrPicFormat = 12'h048;
  localparam logic [11:0] AddrPicQp = 12'h04C;
  localparam logic [11:0] AddrBaseYLo = 12'h050;
  localparam logic [11:0] AddrBaseYHi = 12'h054;
  localparam logic [11:0] AddrBaseCbLo = 12'h058;
  localparam logic [11:0] AddrBaseCbHi = 12'h05C;
  localparam logic [11:0] AddrBaseCrLo = 12'h060;
  localparam logic [11:0] AddrBaseCrHi = 12'h064;
  localparam logic [11:0] AddrStride = 12'h068;
  localparam logic [11:0] AddrPicSearch = 12'h06C;
  localparam logic [11:0] AddrPicRmdCap = 12'h070;
  localparam logic [11:0] AddrPicRdoCount = 12'h074;
  localparam logic [11:0] AddrPicGuard = 12'h078;

  localparam logic [31:0] IdValue = 32'h5450_5A31;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Register fields
  localparam int unsigned CtrlPushBit = 0;
  localparam int unsigned StatusIdleBit = 0;
  localparam int unsigned StatusQueuedLsb = 4;
  localparam int unsigned StatusLiveLsb = 8;
  localparam int unsigned SizeHeightLsb = 16;
  localparam int unsigned FormatBit = 0;
  localparam int unsigned FormatDepthBit = 1;
  localparam int unsigned FormatBankBit = 4;
  localparam int unsigned QpCbLsb = 8;
  localparam int unsigned QpCrLsb = 16;
  localparam int unsigned OffsetW = 5;
  localparam int unsigned BaseW = 40;
  localparam int unsigned BaseHiW = BaseW - 32;
  localparam int unsigned StrideW = 16;
  localparam int unsigned StrideChromaLsb = 16;
  localparam int unsigned SearchDepthMinLsb = 0;
  localparam int unsigned SearchDepthMaxLsb = 4;
  localparam int unsigned SearchTuSplitBit = 8;
  localparam int unsigned SearchStrongSmoothBit = 9;
  localparam int unsigned SearchRoughSplitBit = 10;
  localparam int unsigned SearchSplitMarginLsb = 12;
  localparam int unsigned RmdCapFieldsW = NumDepths * RmdCapW;
  localparam int unsigned RdoCountFieldsW = NumDepths * RdoCountW;
  localparam int unsigned GuardFallbackLsb = 16;
  localparam int unsigned AlignLog2 = 6;
  localparam int unsigned SizeAlignLog2 = 3;
  localparam int unsigned LiveCountW = $clog2(RingDepth + 1);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam logic signed [OffsetW-1:0] MaxChromaOffset = 5'sd12;
  localparam logic [RmdCapW-1:0] MaxRmdCap = RmdCapW'(MaxRmdCands);
  localparam logic [RdoCountW-1:0] MaxRdoCountEnd = 2'd2;

  // Search settings out of reset
  localparam logic [DepthW-1:0] ResetDepthMin = 3'd0;
  localparam logic [DepthW-1:0] ResetDepthMax = 3'd4;
  localparam logic [SplitMarginW-1:0] ResetSplitMargin = 4'd3;
  localparam logic [NumDepths-1:0][RmdCapW-1:0] ResetRmdCap = {NumDepths{4'd10}};
  localparam logic [NumDepths-1:0][RdoCountW-1:0] ResetRdoCount = {2'd2, 2'd3, 2'd3, 2'd3, 2'd2};
  localparam logic [GuardW-1:0] ResetGuardSplit = 16'd2600;
  localparam logic [GuardW-1:0] ResetGuardFallback = 16'd2600;

  // Interrupt bits
  localparam int unsigned IrqPicDone = 0;
  localparam int unsigned IrqPushRefused = 1;
  localparam int unsigned IrqUnmapped = 2;
  localparam int unsigned IrqW = 3;

  typedef enum logic [2:0] {
    PushOk = 3'd0,
    PushQueueFull = 3'd1,
    PushIdInUse = 3'd2,
    PushBadGeometry = 3'd3,
    PushBadLayout = 3'd4
  } push_reason_e;

  logic access;
  logic [11:0] reg_addr;
  logic reg_hit;
  logic [31:0] reg_rdata;
  logic reg_write;
  logic [31:0] lane_mask;
  logic [31:0] write_bits;
  logic [31:0] merged;

  logic table_hit;
  logic [31:0] table_rdata;
  logic mapped;
  logic unmapped_access;

  cfg_t shadow;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic [IrqW-1:0] irq_status_next;
  logic [IrqW-1:0] irq_enable_next;
  push_reason_e push_error;
  logic [PicIdW-1:0] done_id;

  logic [RingDepth-1:0] queued;
  logic [RingDepth-1:0] in_flight;
  logic [RingDepth-1:0] live;
  logic [QueueCountW-1:0] queue_count;
  logic [LiveCountW-1:0] live_count;
  logic [LiveCountW-1:0] flight_count;
  logic queue_valid;
  logic flight_room;
  cfg_t entry[RingDepth];
  logic released;
  logic [PicIdW-1:0] released_pic_id;

  logic push_request;
  logic push_accept;
  logic push_refuse;
  push_reason_e push_reason;
  tag_t free_tag;
  logic ring_full;
  logic id_in_use;
  logic geometry_ok;
  logic search_ok;
  logic guard_ok;
  logic [NumDepths-1:0] depth_ok;
  logic layout_ok;
  logic [WidthW+1:0] luma_row_bytes;
  logic [WidthW+1:0] chroma_row_bytes;

  // APB access
  assign access = psel && penable && rst_n;
  assign reg_addr = {paddr[11:2], 2'b00};
  assign reg_write = access && pwrite && reg_hit;
  assign mapped = reg_hit || table_hit;
  assign unmapped_access = access && !mapped;

  // The reset gate keeps pready low in reset and lets the first access after
  // reset complete, which a registered pready would delay by one cycle.
  assign pready = rst_n;
  assign pslverr = access && (!mapped || push_refuse);
  assign prdata = (access && !pwrite && mapped) ? (reg_hit ? reg_rdata : table_rdata) : '0;

  // Byte lanes
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) lane_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  assign write_bits = pwdata & lane_mask;
  assign merged = (reg_rdata & ~lane_mask) | write_bits;

  // Register read
  always_comb begin
    reg_hit   = 1'b1;
    reg_rdata = '0;
    case (reg_addr)
      AddrId: reg_rdata = IdValue;
      AddrVersion: reg_rdata = VersionValue;
      AddrCtrl: ;
      AddrStatus: begin
        reg_rdata[StatusIdleBit] = live == '0;
        reg_rdata[StatusQueuedLsb+:QueueCountW] = queue_count;
        reg_rdata[StatusLiveLsb+:LiveCountW] = live_count;
      end
      AddrIrqStatus: reg_rdata[IrqW-1:0] = irq_status;
      AddrIrqEnable: reg_rdata[IrqW-1:0] = irq_enable;
      AddrPushError: reg_rdata[2:0] = push_error;
      AddrDoneId: reg_rdata[PicIdW-1:0] = done_id;
      AddrPicId: reg_rdata[PicIdW-1:0] = shadow.pic_id;
      AddrPicSize: begin
        reg_rdata[WidthW-1:0] = shadow.width;
        reg_rdata[SizeHeightLsb+:HeightW] = shadow.height;
      end
      AddrPicFormat: begin
        reg_rdata[FormatBit] = shadow.format;
        reg_rdata[FormatDepthBit] = shadow.bit_depth_10;
        reg_rdata[FormatBankBit] = shadow.bank;
      end
      AddrPicQp: begin
        reg_rdata[QpW-1:0] = shadow.qp;
        reg_rdata[QpCbLsb+:OffsetW] = $unsigned(shadow.cb_qp_offset);
        reg_rdata[QpCrLsb+:OffsetW] = $unsigned(shadow.cr_qp_offset);
      end
      AddrBaseYLo: reg_rdata = shadow.base_y[31:0];
      AddrBaseYHi: reg_rdata[BaseHiW-1:0] = shadow.base_y[BaseW-1:32];
      AddrBaseCbLo: reg_rdata = shadow.base_cb[31:0];
      AddrBaseCbHi: reg_rdata[BaseHiW-1:0] = shadow.base_cb[BaseW-1:32];
      AddrBaseCrLo: reg_rdata = shadow.base_cr[31:0];
      AddrBaseCrHi: reg_rdata[BaseHiW-1:0] = shadow.base_cr[BaseW-1:32];
      AddrStride: begin
        reg_rdata[StrideW-1:0] = shadow.stride_y;
        reg_rdata[StrideChromaLsb+:StrideW] = shadow.stride_c;
      end
      AddrPicSearch: begin
        reg_rdata[SearchDepthMinLsb+:DepthW] = shadow.depth_min;
        reg_rdata[SearchDepthMaxLsb+:DepthW] = shadow.depth_max;
        reg_rdata[SearchTuSplitBit] = shadow.tu_split;
        reg_rdata[SearchStrongSmoothBit] = shadow.strong_smooth;
        reg_rdata[SearchRoughSplitBit] = shadow.rough_split;
        reg_rdata[SearchSplitMarginLsb+:SplitMarginW] = shadow.split_margin;
      end
      AddrPicRmdCap: reg_rdata[RmdCapFieldsW-1:0] = shadow.rmd_cap;
      AddrPicRdoCount: reg_rdata[RdoCountFieldsW-1:0] = shadow.rdo_count;
      AddrPicGuard: begin
        reg_rdata[GuardW-1:0] = shadow.guard_split;
        reg_rdata[GuardFallbackLsb+:GuardW] = shadow.guard_fallback;
      end
      default: reg_hit = 1'b0;
    endcase
  end

  // Shadow set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      shadow.depth_min <= ResetDepthMin;
      shadow.depth_max <= ResetDepthMax;
      shadow.tu_split <= 1'b1;
      shadow.rough_split <= 1'b1;
      shadow.split_margin <= ResetSplitMargin;
      shadow.rmd_cap <= ResetRmdCap;
      shadow.rdo_count <= ResetRdoCount;
      shadow.guard_split <= ResetGuardSplit;
      shadow.guard_fallback <= ResetGuardFallback;
    end else if (reg_write) begin
      case (reg_addr)
        AddrPicId: shadow.pic_id <= merged[PicIdW-1:0];
        AddrPicSize: begin
          shadow.width  <= merged[WidthW-1:0];
          shadow.height <= merged[SizeHeightLsb+:HeightW];
        end
        AddrPicFormat: begin
          shadow.format <= src_format_e'(merged[FormatBit]);
          shadow.bit_depth_10 <= merged[FormatDepthBit];
          shadow.bank <= merged[FormatBankBit];
        end
        AddrPicQp: begin
          shadow.qp <= merged[QpW-1:0];
          shadow.cb_qp_offset <= $signed(merged[QpCbLsb+:OffsetW]);
          shadow.cr_qp_offset <= $signed(merged[QpCrLsb+:OffsetW]);
        end
        AddrBaseYLo: shadow.base_y[31:0] <= merged;
        AddrBaseYHi: shadow.base_y[BaseW-1:32] <= merged[BaseHiW-1:0];
        AddrBaseCbLo: shadow.base_cb[31:0] <= merged;
        AddrBaseCbHi: shadow.base_cb[BaseW-1:32] <= merged[BaseHiW-1:0];
        AddrBaseCrLo: shadow.base_cr[31:0] <= merged;
        AddrBaseCrHi: shadow.base_cr[BaseW-1:32] <= merged[BaseHiW-1:0];
        AddrStride: begin
          shadow.stride_y <= merged[StrideW-1:0];
          shadow.stride_c <= merged[StrideChromaLsb+:StrideW];
        end
        AddrPicSearch: begin
          shadow.depth_min <= merged[SearchDepthMinLsb+:DepthW];
          shadow.depth_max <= merged[SearchDepthMaxLsb+:DepthW];
          shadow.tu_split <= merged[SearchTuSplitBit];
          shadow.strong_smooth <= merged[SearchStrongSmoothBit];
          shadow.rough_split <= merged[SearchRoughSplitBit];
          shadow.split_margin <= merged[SearchSplitMarginLsb+:SplitMarginW];
        end
        AddrPicRmdCap: shadow.rmd_cap <= merged[RmdCapFieldsW-1:0];
        AddrPicRdoCount: shadow.rdo_count <= merged[RdoCountFieldsW-1:0];
        AddrPicGuard: begin
          shadow.guard_split <= merged[GuardW-1:0];
          shadow.guard_fallback <= merged[GuardFallbackLsb+:GuardW];
        end
        default: ;
      endcase
    end
  end

  // Push checks
  assign push_request = reg_write && reg_addr == AddrCtrl && write_bits[CtrlPushBit];
  assign live = queued | in_flight;
  assign ring_full = &live;

  always_comb begin
    free_tag = '0;
    for (int e = int'(RingDepth) - 1; e >= 0; e--) begin
      if (!live[e]) free_tag = tag_t'(e);
    end
  end

  always_comb begin
    id_in_use = 1'b0;
    for (int unsigned e = 0; e < RingDepth; e++) begin
      if (live[e] && entry[e].pic_id == shadow.pic_id) id_in_use = 1'b1;
    end
  end

  assign geometry_ok = shadow.width >= WidthW'(MinWidth)
      && shadow.width <= WidthW'(MaxWidth)
      && shadow.width[SizeAlignLog2-1:0] == '0
      && shadow.height >= HeightW'(MinHeight)
      && shadow.height <= HeightW'(MaxHeight)
      && shadow.height[SizeAlignLog2-1:0] == '0
      && shadow.qp <= QpW'(MaxQp)
      && shadow.cb_qp_offset >= -MaxChromaOffset
      && shadow.cb_qp_offset <= MaxChromaOffset
      && shadow.cr_qp_offset >= -MaxChromaOffset
      && shadow.cr_qp_offset <= MaxChromaOffset
      && search_ok;

  // Search ranges, checked with the geometry as reason 3
  always_comb begin
    for (int unsigned d = 0; d < NumDepths; d++) begin
      depth_ok[d] = shadow.rmd_cap[d] != '0 && shadow.rmd_cap[d] <= MaxRmdCap
          && shadow.rdo_count[d] != '0;
      if (d == 0 || d == MaxDepth) depth_ok[d] &= shadow.rdo_count[d] <= MaxRdoCountEnd;
    end
  end

  // The fallback limit must hold the largest reserve of a CTU
  assign guard_ok = shadow.guard_split <= shadow.guard_fallback
      && shadow.guard_fallback >= (shadow.depth_min == DepthW'(MaxDepth)
      ? GuardW'(GuardFloorNxn) : GuardW'(GuardFloor));

  assign search_ok = shadow.depth_min <= shadow.depth_max
      && shadow.depth_max <= DepthW'(MaxDepth)
      && &depth_ok
      && guard_ok;

  // P010 rows hold two bytes per sample and interleave Cb with Cr, so both
  // planes need 2W bytes. Planar 8-bit needs W for luma and W/2 for chroma.
  always_comb begin
    if (shadow.format == FmtP010) begin
      luma_row_bytes   = {1'b0, shadow.width, 1'b0};
      chroma_row_bytes = {1'b0, shadow.width, 1'b0};
    end else begin
      luma_row_bytes   = {2'b00, shadow.width};
      chroma_row_bytes = {3'b000, shadow.width[WidthW-1:1]};
    end
  end

  assign layout_ok = shadow.base_y[AlignLog2-1:0] == '0
      && shadow.base_cb[AlignLog2-1:0] == '0
      && shadow.base_cr[AlignLog2-1:0] == '0
      && shadow.stride_y[AlignLog2-1:0] == '0
      && shadow.stride_c[AlignLog2-1:0] == '0
      && shadow.stride_y >= StrideW'(luma_row_bytes)
      && shadow.stride_c >= StrideW'(chroma_row_bytes);

  // The pipeline holds at most six pictures in flight, so with fewer than four
  // queued the ring always has room. A full ring is still refused as reason 1
  // so that a live entry can never be overwritten.
  always_comb begin
    if (queue_count == QueueCountW'(QueueDepth) || ring_full) push_reason = PushQueueFull;
    else if (id_in_use) push_reason = PushIdInUse;
    else if (!geometry_ok) push_reason = PushBadGeometry;
    else if (!layout_ok) push_reason = PushBadLayout;
    else push_reason = PushOk;
  end

  assign push_accept = push_request && push_reason == PushOk;
  assign push_refuse = push_request && push_reason != PushOk;

  // Ring and queue
  tpz_ctl_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push_accept),
      .push_tag       (free_tag),
      .push_cfg       (shadow),
      .entry          (entry),
      .queued         (queued),
      .in_flight      (in_flight),
      .queue_count    (queue_count),
      .pic_valid      (queue_valid),
      .pic_tag        (pic.tag),
      .pic_ready      (pic.ready && flight_room),
      .done_valid     (pic_done.valid),
      .done_tag       (pic_done.tag),
      .released       (released),
      .released_pic_id(released_pic_id)
  );

  always_comb begin
    live_count = '0;
    for (int unsigned e = 0; e < RingDepth; e++) live_count += LiveCountW'(live[e]);
  end

  // Commit limit
  // We commit a picture only while fewer than six are in flight, because the
  // pipeline can hold more one-CTU pictures than that and the queue needs its
  // four free entries.
  always_comb begin
    flight_count = '0;
    for (int unsigned e = 0; e < RingDepth; e++) flight_count += LiveCountW'(in_flight[e]);
  end

  assign flight_room = flight_count < LiveCountW'(RingDepth - QueueDepth);
  assign pic.valid = queue_valid && flight_room;

  assign cfg.ring = entry;

  // Rate tables
  tpz_ctl_tables u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .word_addr(paddr[11:2]),
      .write    (access && pwrite),
      .wdata    (pwdata),
      .wstrb    (pstrb),
      .hit      (table_hit),
      .rdata    (table_rdata),
      .tables   (cfg.tables)
  );

  // Status and interrupts
  assign irq_set[IrqPicDone] = released;
  assign irq_set[IrqPushRefused] = push_refuse;
  assign irq_set[IrqUnmapped] = unmapped_access;
  assign irq_clear = (reg_write && reg_addr == AddrIrqStatus) ? write_bits[IrqW-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (reg_write && reg_addr == AddrIrqEnable) ? merged[IrqW-1:0] : irq_enable;

  // irq is registered from the next-state values, so it rises and falls in
  // the same cycle as the IRQ_STATUS and IRQ_ENABLE bits behind it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
      push_error <= PushOk;
      done_id <= '0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq <= |(irq_status_next & irq_enable_next);
      if (push_refuse) push_error <= push_reason;
      if (released) done_id <= released_pic_id;
    end
  end

endmodule
