// MPM coding and the two output streams.
// We take one CTU at a time from tpz_tree and build its syntax and reconstruction packets side
// by side, each into its own stream buffer, so the two streams stall independently. The final
// store half is released once both builders have made their last read, and the next CTU starts
// while the buffers still drain. A picture is reported done when its last CTU has left both
// streams.
module tpz_out
  import tpz_pkg::*;
#(
    localparam int unsigned TagDepth = 4
) (
    input logic clk,
    input logic rst_n,

    tpz_cfg_if.unit      cfg,
    tpz_done_ctu_if.sink ctu_in,
    tpz_fs_rd_if.reader  fs_rd,
    tpz_done_if.source   pic_done,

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

  localparam int unsigned PendingW = $clog2(TagDepth + 1);

  logic accept;
  logic finish;
  logic busy;
  logic ready_q;

  tag_t in_tag;
  logic [WidthW-1:0] in_x;
  logic [HeightW-1:0] in_y;

  // The source slot is latched with the descriptor but no packet carries it
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [DlAddrW-1:0] dl_count;
  logic [CtuDistW-1:0] distortion;
  logic [RateW-1:0] rate;
  logic [NominalW-1:0] nominal;
  logic guard_split_hit;
  logic guard_fallback_hit;
  logic [PicIdW-1:0] pic_id;
  logic bit_depth_10;
  logic signed [4:0] cb_qp_offset;
  logic signed [4:0] cr_qp_offset;
  logic strong_smooth;
  logic [WidthW-1:0] width_left;
  logic [HeightW-1:0] height_left;

  logic [StreamW-1:0] header;
  logic [StreamW-1:0] stats;
  logic [StreamW-1:0] trailer;
  logic [TuserW-1:0] user;

  logic syn_done;
  logic rec_done;
  logic syn_pic_end;
  logic rec_pic_end;
  logic release_q;
  logic half_q;

  logic [PendingW-1:0] syn_pending;
  logic [PendingW-1:0] rec_pending;
  logic syn_has_end;
  logic rec_has_end;
  logic report;
  logic tag_empty;
  tag_t tag_head;
  logic done_valid_q;
  tag_t done_tag_q;

  // CTU handover
  assign accept = ctu_in.valid && ready_q;
  assign finish = busy && syn_done && rec_done;
  assign ctu_in.ready = ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      ready_q   <= 1'b0;
      release_q <= 1'b0;
      half_q    <= 1'b0;
    end else begin
      if (accept) busy <= 1'b1;
      else if (finish) busy <= 1'b0;
      ready_q   <= !accept && (!busy || finish);
      release_q <= finish;
      if (accept) half_q <= ctu_in.info.fs_half;
    end
  end

  // Picture settings are latched with the CTU because the ring entry is stable while committed
  assign in_tag = ctu_in.info.desc.tag;
  assign in_x   = WidthW'(ctu_in.info.desc.ctu_x) << CtuLog2;
  assign in_y   = HeightW'(ctu_in.info.desc.ctu_y) << CtuLog2;

  always_ff @(posedge clk) begin
    if (accept) begin
      desc               <= ctu_in.info.desc;
      dl_count           <= ctu_in.info.dl_count;
      distortion         <= ctu_in.info.distortion;
      rate               <= ctu_in.info.rate;
      nominal            <= ctu_in.info.nominal;
      guard_split_hit    <= ctu_in.info.guard_split_hit;
      guard_fallback_hit <= ctu_in.info.guard_fallback_hit;
      pic_id             <= cfg.ring[in_tag].pic_id;
      bit_depth_10       <= cfg.ring[in_tag].bit_depth_10;
      cb_qp_offset       <= cfg.ring[in_tag].cb_qp_offset;
      cr_qp_offset       <= cfg.ring[in_tag].cr_qp_offset;
      strong_smooth      <= cfg.ring[in_tag].strong_smooth;
      width_left         <= cfg.ring[in_tag].width - in_x;
      height_left        <= cfg.ring[in_tag].height - in_y;
    end
  end

  assign header = {
    RecHdr,
    pic_id,
    desc.ctu_x,
    desc.ctu_y,
    desc.qp,
    desc.tag,
    desc.first,
    desc.last,
    bit_depth_10,
    cb_qp_offset,
    cr_qp_offset,
    strong_smooth,
    8'd0
  };
  assign stats = {RecStats, nominal, guard_split_hit, guard_fallback_hit, 42'd0};
  assign trailer = {RecEnd, distortion, rate};
  assign user = {1'b0, desc.first};

  // Final store
  assign fs_rd.half = half_q;
  assign fs_rd.release_valid = release_q;

  tpz_out_syn u_syn (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (accept),
      .left_avail  (ctu_in.info.desc.ctu_x != '0),
      .finish      (finish),
      .dl_count    (dl_count),
      .header      (header),
      .stats       (stats),
      .trailer     (trailer),
      .user        (user),
      .pic_end     (desc.last),
      .done        (syn_done),
      .dl_en       (fs_rd.dl_en),
      .dl_addr     (fs_rd.dl_addr),
      .dl_rdata    (fs_rd.dl_rdata),
      .level_en    (fs_rd.level_en),
      .level_addr  (fs_rd.level_addr),
      .level_rdata (fs_rd.level_rdata),
      .tdata       (syn_tdata),
      .tvalid      (syn_tvalid),
      .tready      (syn_tready),
      .tlast       (syn_tlast),
      .tuser       (syn_tuser),
      .pic_end_sent(syn_pic_end)
  );

  tpz_out_rec u_rec (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (accept),
      .finish      (finish),
      .width_left  (width_left),
      .height_left (height_left),
      .header      (header),
      .user        (user),
      .pic_end     (desc.last),
      .done        (rec_done),
      .recon_en    (fs_rd.recon_en),
      .recon_addr  (fs_rd.recon_addr),
      .recon_rdata (fs_rd.recon_rdata),
      .tdata       (rec_tdata),
      .tvalid      (rec_tvalid),
      .tready      (rec_tready),
      .tlast       (rec_tlast),
      .tuser       (rec_tuser),
      .pic_end_sent(rec_pic_end)
  );

  // Picture done
  // One stream can finish a few packets ahead of the other, so each counts the last packets it
  // has sent and not yet reported, and the tags wait in order until both streams have them.
  // Four tags suffice because the slower stream holds at most six beats after the store reads.
  assign syn_has_end = syn_pending != '0 || syn_pic_end;
  assign rec_has_end = rec_pending != '0 || rec_pic_end;
  assign report = !tag_empty && syn_has_end && rec_has_end;

  tpz_fifo #(
      .Width(TagW),
      .Depth(TagDepth)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept && ctu_in.info.desc.last),
      .push_data(ctu_in.info.desc.tag),
      .pop      (report),
      .head     (tag_head),
      .empty    (tag_empty),
      // At most one last CTU per picture is pending here, so the full flag is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .full     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_pending  <= '0;
      rec_pending  <= '0;
      done_valid_q <= 1'b0;
      done_tag_q   <= '0;
    end else begin
      syn_pending  <= syn_pending + PendingW'(syn_pic_end) - PendingW'(report);
      rec_pending  <= rec_pending + PendingW'(rec_pic_end) - PendingW'(report);
      done_valid_q <= report;
      if (report) done_tag_q <= tag_head;
    end
  end

  assign pic_done.valid = done_valid_q;
  assign pic_done.tag   = done_tag_q;

endmodule
