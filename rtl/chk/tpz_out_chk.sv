// Assertions for tpz_out: stream rules, packet framing and CTU bookkeeping
module tpz_out_chk
  import tpz_pkg::*;
#(
    localparam int unsigned Depth  = 8,
    localparam int unsigned MaxLag = 4,
    localparam int unsigned IndexW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic      ctu_valid,
    input logic      ctu_ready,
    input ctu_done_t ctu_info,

    input logic                    fs_half,
    input logic                    fs_release,
    input logic                    fs_recon_en,
    input logic                    fs_level_en,
    input logic                    fs_dl_en,
    input logic      [DlAddrW-1:0] fs_dl_addr,
    // Only the fields of the shape checks are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dl_entry_t               fs_dl_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic pic_done_valid,
    input tag_t pic_done_tag,

    input logic [StreamW-1:0] syn_tdata,
    input logic               syn_tvalid,
    input logic               syn_tready,
    input logic               syn_tlast,
    input logic [ TuserW-1:0] syn_tuser,

    input logic [StreamW-1:0] rec_tdata,
    input logic               rec_tvalid,
    input logic               rec_tready,
    input logic               rec_tlast,
    input logic [ TuserW-1:0] rec_tuser,

    // Internals
    input logic               syn_issue,
    input logic               syn_credit_ok,
    input logic               rec_issue,
    input logic               rec_credit_ok,
    input logic [ WidthW-1:0] width_left,
    input logic [HeightW-1:0] height_left
);

  typedef struct packed {
    ctu_done_t   info;
    logic [31:0] rec_beats;
  } ctu_rec_t;

  ctu_rec_t queue[Depth];
  tag_t last_tags[Depth];
  int unsigned accepted;
  int unsigned released;
  int unsigned syn_packets;
  int unsigned rec_packets;
  int unsigned syn_last_packets;
  int unsigned rec_last_packets;
  int unsigned pics_done;
  int unsigned last_ctus;

  logic accept;
  logic accept_q;
  logic holding;
  logic held_half;
  logic reading;
  logic [31:0] width;
  logic [31:0] height;

  logic syn_beat;
  logic syn_open;
  logic syn_stall_q;
  logic syn_same;
  logic [StreamW-1:0] syn_tdata_q;
  logic syn_tlast_q;
  logic [TuserW-1:0] syn_tuser_q;
  logic [IndexW-1:0] syn_slot;
  logic [3:0] syn_type;
  int unsigned syn_levels_left;
  logic syn_header_ok;
  logic syn_record_ok;
  logic syn_trailer_here;
  logic syn_trailer_ok;
  logic syn_typed;
  logic syn_after_stats;
  logic syn_stats_ok;

  logic dl_valid_q;
  logic dl_leaf;
  logic dl_chroma_rule;

  logic rec_beat;
  logic rec_open;
  logic rec_stall_q;
  logic rec_same;
  logic [StreamW-1:0] rec_tdata_q;
  logic rec_tlast_q;
  logic [TuserW-1:0] rec_tuser_q;
  logic [IndexW-1:0] rec_slot;
  int unsigned rec_beats;
  logic rec_header_ok;
  logic rec_last_here;

  // The source slot appears in no packet, so its bits go unread here
  /* verilator lint_off UNUSEDSIGNAL */
  ctu_desc_t syn_desc;
  ctu_desc_t rec_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  logic ctu_stall_q;
  ctu_done_t ctu_info_q;
  logic pics_owed;
  logic pic_done_ok;

  // Header bits 43:20 as the CTU descriptor gives them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [23:0] header_fields(input ctu_desc_t desc);
    return {desc.ctu_x, desc.ctu_y, desc.qp, desc.tag, desc.first, desc.last};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign accept = ctu_valid && ctu_ready;
  assign holding = released + 1 == accepted;
  assign reading = fs_recon_en || fs_level_en || fs_dl_en;
  assign width = width_left >= WidthW'(CtuSize) ? CtuSize : 32'(width_left);
  assign height = height_left >= HeightW'(CtuSize) ? CtuSize : 32'(height_left);

  assign syn_beat = syn_tvalid && syn_tready;
  assign syn_slot = IndexW'(syn_packets);
  assign syn_desc = queue[syn_slot].info.desc;
  assign syn_type = syn_tdata[63:60];
  assign syn_same = syn_tdata == syn_tdata_q && {syn_tlast, syn_tuser} == {syn_tlast_q, syn_tuser_q};
  assign syn_header_ok = syn_type == RecHdr && syn_tdata[43:20] == header_fields(syn_desc);
  assign syn_record_ok = syn_type inside {RecCu, RecTt, RecRes, RecStats, RecEnd};
  assign syn_trailer_here = syn_open && syn_levels_left == 0 && syn_type == RecEnd;
  assign syn_trailer_ok = syn_tdata[59:24] == queue[syn_slot].info.distortion
      && syn_tdata[23:0] == queue[syn_slot].info.rate;
  assign syn_typed = syn_open && syn_levels_left == 0;
  assign syn_stats_ok = syn_tdata[59:44] == queue[syn_slot].info.nominal
      && syn_tdata[43] == queue[syn_slot].info.guard_split_hit
      && syn_tdata[42] == queue[syn_slot].info.guard_fallback_hit && syn_tdata[41:0] == '0;

  // Decision list entries as the contract with tpz_tree gives them
  assign dl_leaf = fs_dl_rdata.cbf_luma_coded;
  assign dl_chroma_rule = dl_leaf
      && (fs_dl_rdata.log2_size >= 3'd3 || (fs_dl_rdata.x4[0] && fs_dl_rdata.y4[0]));

  assign rec_beat = rec_tvalid && rec_tready;
  assign rec_slot = IndexW'(rec_packets);
  assign rec_desc = queue[rec_slot].info.desc;
  assign rec_same = rec_tdata == rec_tdata_q && {rec_tlast, rec_tuser} == {rec_tlast_q, rec_tuser_q};
  assign rec_header_ok = rec_tdata[63:60] == RecHdr && rec_tdata[43:20] == header_fields(rec_desc);
  assign rec_last_here = rec_beats + 1 == queue[rec_slot].rec_beats;

  assign pics_owed = pics_done < syn_last_packets && pics_done < rec_last_packets;
  assign pic_done_ok = pics_owed && pic_done_tag == last_tags[IndexW'(pics_done)];

  // Previous cycle
  always_ff @(posedge clk) begin
    ctu_stall_q <= rst_n && ctu_valid && !ctu_ready;
    ctu_info_q  <= ctu_info;
    syn_stall_q <= rst_n && syn_tvalid && !syn_tready;
    syn_tdata_q <= syn_tdata;
    syn_tlast_q <= syn_tlast;
    syn_tuser_q <= syn_tuser;
    rec_stall_q <= rst_n && rec_tvalid && !rec_tready;
    rec_tdata_q <= rec_tdata;
    rec_tlast_q <= rec_tlast;
    rec_tuser_q <= rec_tuser;
    dl_valid_q  <= rst_n && fs_dl_en;
  end

  // CTUs, releases and packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted         <= 0;
      released         <= 0;
      syn_packets      <= 0;
      rec_packets      <= 0;
      syn_last_packets <= 0;
      rec_last_packets <= 0;
      pics_done        <= 0;
      last_ctus        <= 0;
      accept_q         <= 1'b0;
      syn_open         <= 1'b0;
      syn_after_stats  <= 1'b0;
      rec_open         <= 1'b0;
      syn_levels_left  <= 0;
      rec_beats        <= 0;
    end else begin
      accept_q <= accept;
      if (accept) begin
        queue[IndexW'(accepted)].info <= ctu_info;
        held_half <= ctu_info.fs_half;
        accepted <= accepted + 1;
        if (ctu_info.desc.last) begin
          last_tags[IndexW'(last_ctus)] <= ctu_info.desc.tag;
          last_ctus <= last_ctus + 1;
        end
      end
      if (accept_q) queue[IndexW'(accepted-1)].rec_beats <= 1 + 3 * width * height / 8;
      if (fs_release) released <= released + 1;
      if (pic_done_valid) pics_done <= pics_done + 1;

      if (syn_beat) begin
        syn_open <= !syn_tlast;
        syn_after_stats <= syn_typed && syn_type == RecStats;
        if (syn_levels_left != 0) syn_levels_left <= syn_levels_left - 1;
        else if (syn_open && syn_type == RecRes) syn_levels_left <= 1 << (2 * syn_tdata[57:55] - 2);
        if (syn_tlast) begin
          syn_packets <= syn_packets + 1;
          if (syn_desc.last) syn_last_packets <= syn_last_packets + 1;
        end
      end

      if (rec_beat) begin
        rec_open  <= !rec_tlast;
        rec_beats <= rec_tlast ? 0 : rec_beats + 1;
        if (rec_tlast) begin
          rec_packets <= rec_packets + 1;
          if (rec_desc.last) rec_last_packets <= rec_last_packets + 1;
        end
      end
    end
  end

  // Handshakes
  a_ctu_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctu_valid));
  a_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctu_stall_q || (ctu_valid && ctu_info == ctu_info_q));

  a_syn_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(syn_tvalid));
  a_rec_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rec_tvalid));
  a_syn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_stall_q || (syn_tvalid && syn_same));
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_stall_q || (rec_tvalid && rec_same));
  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n || (!syn_tvalid && !rec_tvalid));

  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fs_release));
  a_reads_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(reading));
  a_pic_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pic_done_valid));

  // Beat credits
  a_syn_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_issue || syn_credit_ok);
  a_rec_credit :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_issue || rec_credit_ok);

  // One CTU in the final store at a time, released exactly once
  a_accept_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !accept || released + 32'(fs_release) == accepted);
  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) !fs_release || holding);
  a_reads_in_ctu :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reading || (holding && fs_half == held_half));
  a_dl_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fs_dl_en || fs_dl_addr < queue[IndexW'(accepted-1)].info.dl_count);

  // One packet per CTU on each stream, in order
  a_syn_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
      syn_packets <= accepted && accepted - syn_packets <= MaxLag);
  a_rec_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_packets <= accepted && accepted - rec_packets <= MaxLag);
  a_syn_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_beat || syn_packets < accepted);
  a_rec_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_beat || rec_packets < accepted);

  // Packet framing
  a_syn_header :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_beat || syn_open || syn_header_ok);
  a_syn_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      !syn_beat || !syn_open || syn_levels_left != 0 || syn_record_ok);
  a_syn_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_beat || syn_tlast == syn_trailer_here);
  a_syn_trailer_values :
  assert property (@(posedge clk) disable iff (!rst_n) !syn_beat || !syn_tlast || syn_trailer_ok);
  a_syn_stats_then_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !syn_beat || !syn_typed || (syn_type == RecEnd) == syn_after_stats);
  a_syn_stats_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      !syn_beat || !syn_typed || syn_type != RecStats || syn_stats_ok);

  // Decision list entries
  a_dl_chroma_here :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dl_valid_q || fs_dl_rdata.kind != DlTt || fs_dl_rdata.chroma_here == dl_chroma_rule);
  a_dl_tt_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dl_valid_q || fs_dl_rdata.kind != DlTt
      || (fs_dl_rdata.log2_size >= 3'd2 && fs_dl_rdata.log2_size <= 3'd6));
  a_dl_cu_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dl_valid_q || fs_dl_rdata.kind != DlCu
      || (fs_dl_rdata.log2_size >= 3'd3 && fs_dl_rdata.log2_size <= 3'd6
      && fs_dl_rdata.split_count <= 3'd3
      && (!fs_dl_rdata.part_nxn || fs_dl_rdata.log2_size == 3'd3)
      && fs_dl_rdata.chroma_idx <= 3'd4));
  a_rec_header :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_beat || rec_open || rec_header_ok);
  a_rec_length :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_beat || rec_tlast == rec_last_here);
  a_syn_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      !syn_tvalid || syn_tuser == {1'b0, syn_desc.first});
  a_rec_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_tvalid || rec_tuser == {1'b0, rec_desc.first});

  // Picture done one cycle after its last CTU has left both streams
  a_pic_done_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pic_done_valid || pic_done_ok);
  a_pic_done_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) !pics_owed || pic_done_valid);

  // Cover points
  c_syn_stall_on_last :
  cover property (@(posedge clk) disable iff (!rst_n) syn_tvalid && syn_tlast && !syn_tready);
  c_rec_stall_on_last :
  cover property (@(posedge clk) disable iff (!rst_n) rec_tvalid && rec_tlast && !rec_tready);
  c_syn_first_packet :
  cover property (@(posedge clk) disable iff (!rst_n) syn_beat && !syn_open && syn_tuser != '0);
  c_rec_first_packet :
  cover property (@(posedge clk) disable iff (!rst_n) rec_beat && !rec_open && rec_tuser != '0);
  c_pic_done :
  cover property (@(posedge clk) disable iff (!rst_n) pic_done_valid);

endmodule
