// Assertions for tpz_ctl
module tpz_ctl_chk
  import tpz_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(QueueDepth + 1),
    localparam int unsigned LiveCountW = $clog2(RingDepth + 1),
    localparam int unsigned IrqW = 3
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
    input logic [       IrqW-1:0] irq_enable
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

  apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable) || (paddr == prior_paddr && pwrite == prior_pwrite
      && pwdata == prior_pwdata && pstrb == prior_pstrb));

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
  assert property (@(posedge clk) disable iff (!rst_n) pic_valid == (queue_count != '0));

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
