// Proof wrapper for the picture queue and configuration ring of tpz_ctl.
// We keep our own model of the queue, the ring states and the picture IDs, written from
// the interface specification, and check tpz_ctl against it through APB and the two
// picture handshakes. APB follows the protocol, while fetch and out act at random.
module tpz_ctl_formal
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,

    input logic pic_ready,
    input logic done_valid,
    input tag_t done_tag
);

  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned LiveW = $clog2(RingDepth + 1);
  localparam int unsigned AlignW = 6;
  localparam int signed MaxOffset = 12;

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  tpz_cfg_if cfg ();
  tpz_pic_if pic ();
  tpz_done_if pic_done ();

  assign pic.ready = pic_ready;
  assign pic_done.valid = done_valid;
  assign pic_done.tag = done_tag;

  tpz_ctl dut (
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
      .cfg     (cfg),
      .pic     (pic),
      .pic_done(pic_done)
  );

`ifdef FORMAL
  logic started = 1'b0;
  logic prior_setup;
  logic [11:0] prior_paddr;
  logic prior_pwrite;
  logic [31:0] prior_pwdata;
  logic [3:0] prior_pstrb;

  logic access;
  logic [11:0] word;
  logic [31:0] strobe_mask;
  logic [31:0] written;
  logic [31:0] old_word;
  logic [31:0] new_word;

  // Shadow fields that the push checks read, and PIC_SEARCH whole
  logic [PicIdW-1:0] pic_id;
  logic [WidthW-1:0] width;
  logic [HeightW-1:0] height;
  src_format_e format;
  qp_t qp;
  logic signed [4:0] cb_offset;
  logic signed [4:0] cr_offset;
  logic [AlignW-1:0] base_y_low;
  logic [AlignW-1:0] base_cb_low;
  logic [AlignW-1:0] base_cr_low;
  logic [15:0] stride_y;
  logic [15:0] stride_c;
  logic [2:0] depth_min;
  logic [2:0] depth_max;
  logic tu_split;
  logic strong_smooth;
  logic rough_split;
  logic [3:0] split_margin;
  logic [31:0] search_word;
  logic [4:0][3:0] rmd_cap;
  logic [4:0][1:0] rdo_count;
  logic [15:0] guard_split;
  logic [15:0] guard_fallback;

  // Reference queue and ring
  logic [RingDepth-1:0] queued;
  logic [RingDepth-1:0] in_flight;
  logic [RingDepth-1:0] live;
  tag_t order[QueueDepth];
  logic [CountW-1:0] count;
  logic [PicIdW-1:0] ids[RingDepth];
  logic [2:0] last_reason;

  logic push;
  logic commit;
  logic release_now;
  tag_t lowest_free;
  logic id_taken;
  logic geometry_bad;
  logic search_bad;
  logic layout_bad;
  logic [16:0] luma_bytes;
  logic [16:0] chroma_bytes;
  logic [2:0] reason;
  logic [LiveW-1:0] live_count;
  logic [CountW-1:0] tail;
  logic [CountW-1:0] queued_count;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    prior_setup <= psel && !penable;
    prior_paddr <= paddr;
    prior_pwrite <= pwrite;
    prior_pwdata <= pwdata;
    prior_pstrb <= pstrb;
  end

  // Reset first, then APB by the protocol
  always_comb begin
    if (!started) assume (!rst_n);
    if (started && psel && penable) begin
      assume (prior_setup);
      assume (paddr == prior_paddr && pwrite == prior_pwrite);
      if (pwrite) assume (pwdata == prior_pwdata && pstrb == prior_pstrb);
    end
  end

  // APB writes
  assign access = rst_n && psel && penable;
  assign word   = {paddr[11:2], 2'b00};

  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) strobe_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  assign search_word = {
    16'd0,
    split_margin,
    1'b0,
    rough_split,
    strong_smooth,
    tu_split,
    1'b0,
    depth_max,
    1'b0,
    depth_min
  };

  // Register words as the model holds them, with the write merged in
  always_comb begin
    case (word)
      12'h040: old_word = 32'(pic_id);
      12'h044: old_word = {4'd0, height, 3'd0, width};
      12'h048: old_word = 32'(format);
      12'h04C: old_word = {11'd0, cr_offset, 3'd0, cb_offset, 2'd0, qp};
      12'h050: old_word = 32'(base_y_low);
      12'h058: old_word = 32'(base_cb_low);
      12'h060: old_word = 32'(base_cr_low);
      12'h068: old_word = {stride_c, stride_y};
      12'h06C: old_word = search_word;
      12'h070: old_word = {12'd0, rmd_cap};
      12'h074: old_word = {22'd0, rdo_count};
      12'h078: old_word = {guard_fallback, guard_split};
      default: old_word = '0;
    endcase
  end

  assign written  = access && pwrite ? pwdata & strobe_mask : '0;
  assign new_word = (old_word & ~strobe_mask) | written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_id <= '0;
      width <= '0;
      height <= '0;
      format <= FmtP010;
      qp <= '0;
      cb_offset <= '0;
      cr_offset <= '0;
      base_y_low <= '0;
      base_cb_low <= '0;
      base_cr_low <= '0;
      stride_y <= '0;
      stride_c <= '0;
      depth_min <= 3'd0;
      depth_max <= 3'd4;
      tu_split <= 1'b1;
      strong_smooth <= 1'b0;
      rough_split <= 1'b1;
      split_margin <= 4'd3;
      rmd_cap <= 20'hAAAAA;
      rdo_count <= 10'h2FE;
      guard_split <= 16'd2600;
      guard_fallback <= 16'd2600;
    end else if (access && pwrite) begin
      case (word)
        12'h040: pic_id <= new_word[PicIdW-1:0];
        12'h044: begin
          width  <= new_word[WidthW-1:0];
          height <= new_word[27:16];
        end
        12'h048: format <= src_format_e'(new_word[0]);
        12'h04C: begin
          qp <= new_word[5:0];
          cb_offset <= new_word[12:8];
          cr_offset <= new_word[20:16];
        end
        12'h050: base_y_low <= new_word[AlignW-1:0];
        12'h058: base_cb_low <= new_word[AlignW-1:0];
        12'h060: base_cr_low <= new_word[AlignW-1:0];
        12'h068: begin
          stride_y <= new_word[15:0];
          stride_c <= new_word[31:16];
        end
        12'h06C: begin
          depth_min <= new_word[2:0];
          depth_max <= new_word[6:4];
          tu_split <= new_word[8];
          strong_smooth <= new_word[9];
          rough_split <= new_word[10];
          split_margin <= new_word[15:12];
        end
        12'h070: rmd_cap <= new_word[19:0];
        12'h074: rdo_count <= new_word[9:0];
        12'h078: begin
          guard_split <= new_word[15:0];
          guard_fallback <= new_word[31:16];
        end
        default: ;
      endcase
    end
  end

  // Push decision as the register description gives it
  assign push = access && pwrite && word == 12'h008 && written[0];
  assign commit = pic.valid && pic_ready;
  assign release_now = done_valid && done_tag < TagW'(RingDepth) && in_flight[done_tag];
  assign live = queued | in_flight;

  always_comb begin
    lowest_free = '0;
    for (int e = int'(RingDepth) - 1; e >= 0; e--) if (!live[e]) lowest_free = tag_t'(e);
  end

  always_comb begin
    id_taken = 1'b0;
    for (int unsigned e = 0; e < RingDepth; e++) if (live[e] && ids[e] == pic_id) id_taken = 1'b1;
  end

  assign geometry_bad = width < 13'd64 || width > 13'd4096 || width[2:0] != '0
      || height < 12'd64 || height > 12'd2160 || height[2:0] != '0 || qp > 6'd51
      || int'(cb_offset) < -MaxOffset || int'(cb_offset) > MaxOffset
      || int'(cr_offset) < -MaxOffset || int'(cr_offset) > MaxOffset || search_bad;

  // Search settings, also refused as reason 3. The fallback limit must hold the largest reserve
  // of a CTU plus the loop exit.
  always_comb begin
    search_bad = depth_min > depth_max || depth_max > 3'd4 || guard_split > guard_fallback
        || guard_fallback < (depth_min == 3'd4 ? 16'd3080 : 16'd2184);
    for (int unsigned d = 0; d < 5; d++) begin
      if (rmd_cap[d] == 4'd0 || rmd_cap[d] > 4'd10 || rdo_count[d] == 2'd0) search_bad = 1'b1;
      if ((d == 0 || d == 4) && rdo_count[d] > 2'd2) search_bad = 1'b1;
    end
  end

  assign luma_bytes = format == FmtP010 ? 17'(width) * 17'd2 : 17'(width);
  assign chroma_bytes = format == FmtP010 ? 17'(width) * 17'd2 : 17'(width) / 17'd2;

  assign layout_bad = base_y_low != '0 || base_cb_low != '0 || base_cr_low != '0
      || stride_y[AlignW-1:0] != '0 || stride_c[AlignW-1:0] != '0
      || 17'(stride_y) < luma_bytes || 17'(stride_c) < chroma_bytes;

  // A full ring with fewer than four queued pictures is refused as a full queue
  always_comb begin
    if (count == CountW'(QueueDepth) || live == '1) reason = 3'd1;
    else if (id_taken) reason = 3'd2;
    else if (geometry_bad) reason = 3'd3;
    else if (layout_bad) reason = 3'd4;
    else reason = 3'd0;
  end

  assign tail = count - CountW'(commit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      in_flight <= '0;
      count <= '0;
      last_reason <= '0;
    end else begin
      if (commit) begin
        queued[order[0]] <= 1'b0;
        in_flight[order[0]] <= 1'b1;
        for (int unsigned i = 0; i + 1 < QueueDepth; i++) order[i] <= order[i+1];
      end
      if (release_now) in_flight[done_tag] <= 1'b0;
      if (push && reason == '0) begin
        queued[lowest_free] <= 1'b1;
        ids[lowest_free] <= pic_id;
        order[tail] <= lowest_free;
      end
      if (push && reason != '0) last_reason <= reason;
      count <= count + CountW'(push && reason == '0) - CountW'(commit);
    end
  end

  always_comb begin
    live_count = '0;
    for (int unsigned e = 0; e < RingDepth; e++) live_count += LiveW'(live[e]);
  end

  always_comb begin
    queued_count = '0;
    for (int unsigned e = 0; e < RingDepth; e++) queued_count += CountW'(queued[e]);
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // The model itself: every queued tag once, in the queue, in range
      assert (queued_count == count && count <= CountW'(QueueDepth));
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (i < count) assert (order[i] < TagW'(RingDepth) && queued[order[i]]);
        for (int unsigned j = i + 1; j < QueueDepth; j++) begin
          if (j < count) assert (order[i] != order[j]);
        end
      end

      // Entry states and queue order
      assert ((dut.queued & dut.in_flight) == '0);
      assert (dut.queued == queued);
      assert (dut.in_flight == in_flight);
      assert (dut.queue_count == count);
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (i < count) assert (dut.u_ring.queue[dut.u_ring.head+2'(i)] == order[i]);
      end
      for (int unsigned e = 0; e < RingDepth; e++) begin
        if (live[e]) assert (dut.entry[e].pic_id == ids[e]);
      end

      // Shadow fields behind the checks
      assert (dut.shadow.pic_id == pic_id);
      assert (dut.shadow.width == width && dut.shadow.height == height);
      assert (dut.shadow.format == format && dut.shadow.qp == qp);
      assert (dut.shadow.cb_qp_offset == cb_offset && dut.shadow.cr_qp_offset == cr_offset);
      assert (dut.shadow.base_y[AlignW-1:0] == base_y_low);
      assert (dut.shadow.base_cb[AlignW-1:0] == base_cb_low);
      assert (dut.shadow.base_cr[AlignW-1:0] == base_cr_low);
      assert (dut.shadow.stride_y == stride_y && dut.shadow.stride_c == stride_c);
      assert (dut.shadow.depth_min == depth_min && dut.shadow.depth_max == depth_max);
      assert (dut.shadow.tu_split == tu_split && dut.shadow.strong_smooth == strong_smooth);
      assert (dut.shadow.rough_split == rough_split && dut.shadow.split_margin == split_margin);
      assert (dut.shadow.rmd_cap == rmd_cap && dut.shadow.rdo_count == rdo_count);
      assert (dut.shadow.guard_split == guard_split && dut.shadow.guard_fallback == guard_fallback);

      // Commit only of the oldest queued picture, and only while fewer than six are in flight
      assert (pic.valid == (count != '0 && $countones(in_flight) < RingDepth - QueueDepth));
      if (pic.valid) assert (pic.tag == order[0]);

      // Allocation of the lowest free entry only, and refusal exactly by the rules
      if (dut.push_accept) assert (!live[dut.free_tag] && dut.free_tag == lowest_free);
      if (push) assert (pslverr == (reason != '0));
      if (push) assert (dut.push_accept == (reason == '0));

      // Release only of an entry in flight
      if (dut.released) assert (release_now);

      // STATUS and PUSH_ERROR as firmware reads them
      assert (dut.push_error == last_reason);
      if (access && !pwrite && word == 12'h00C) begin
        assert (prdata == {20'd0, 4'(live_count), 1'b0, 3'(count), 3'd0, live == '0});
      end
      if (access && !pwrite && word == 12'h018) assert (prdata == {29'd0, last_reason});
      if (access && !pwrite && word == 12'h06C) assert (prdata == search_word);
    end
  end
`endif

endmodule
