// Proof wrapper for the syntax packet builder of tpz_out.
// We show that the builder keeps the credit rule that the stream stage proof assumes and
// that its decision list prefetch FIFO never overflows or underflows, for any list contents.
// The CTU control follows tpz_out: one CTU at a time, inputs held until finish.
module tpz_out_syn_formal
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic                 left_avail,
    input logic                 finish,
    input logic [ DlAddrW-1:0]  dl_count,
    input logic [StreamW-1:0]   header,
    input logic [StreamW-1:0]   stats,
    input logic [StreamW-1:0]   trailer,
    input logic [ TuserW-1:0]   user,
    input logic                 pic_end,
    input dl_entry_t            dl_rdata,
    input logic [BlkLevelW-1:0] level_rdata,
    input logic                 tready
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic done;
  logic dl_en;
  logic [DlAddrW-1:0] dl_addr;
  logic level_en;
  logic [FsAddrW-1:0] level_addr;
  logic [StreamW-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [TuserW-1:0] tuser;
  logic pic_end_sent;

  tpz_out_syn dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .left_avail  (left_avail),
      .finish      (finish),
      .dl_count    (dl_count),
      .header      (header),
      .stats       (stats),
      .trailer     (trailer),
      .user        (user),
      .pic_end     (pic_end),
      .done        (done),
      .dl_en       (dl_en),
      .dl_addr     (dl_addr),
      .dl_rdata    (dl_rdata),
      .level_en    (level_en),
      .level_addr  (level_addr),
      .level_rdata (level_rdata),
      .tdata       (tdata),
      .tvalid      (tvalid),
      .tready      (tready),
      .tlast       (tlast),
      .tuser       (tuser),
      .pic_end_sent(pic_end_sent)
  );

`ifdef FORMAL
  logic started = 1'b0;
  logic busy;
  logic prior_start;
  logic [DlAddrW-1:0] prior_dl_count;
  logic [CountW-1:0] list_count;
  logic prior_issue;
  logic prior_stall;
  logic [StreamW-1:0] prior_tdata;
  logic prior_tlast;
  logic [TuserW-1:0] prior_tuser;
  logic [CountW-1:0] fifo_count;

  assign fifo_count = dut.u_port.u_buffer.count;
  assign list_count = dut.u_prefetch.count;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    prior_start <= start;
    prior_dl_count <= dl_count;
    prior_issue <= rst_n && dut.issue;
    prior_stall <= rst_n && tvalid && !tready;
    prior_tdata <= tdata;
    prior_tlast <= tlast;
    prior_tuser <= tuser;
    if (!rst_n) busy <= 1'b0;
    else if (start) busy <= 1'b1;
    else if (finish) busy <= 1'b0;
  end

  // Environment
  always_comb begin
    if (!started) assume (!rst_n);
    if (start) assume (!busy);
    if (finish) assume (busy && done && !start);
    if (busy && !prior_start) assume (dl_count == prior_dl_count);
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      if (dut.issue) assert (dut.credit_ok);
      assert (dut.u_port.push == prior_issue);
      assert (32'(dut.u_port.credit) + 32'(dut.u_port.push) + 32'(fifo_count) == Depth);
      assert (32'(dut.fetch_credit) + 32'(dut.entry_valid_q) + 32'(list_count) == Depth);
      assert (fifo_count <= CountW'(Depth));
      if (dut.u_port.u_buffer.push && !dut.u_port.u_buffer.pop) begin
        assert (fifo_count != CountW'(Depth));
      end
      if (dut.u_port.u_buffer.pop) assert (fifo_count != '0);
      assert (list_count <= CountW'(Depth));
      if (dut.u_prefetch.push && !dut.u_prefetch.pop) assert (list_count != CountW'(Depth));
      if (dut.u_prefetch.pop) assert (list_count != '0);
      if (start) assert (list_count == '0 && !dut.u_prefetch.push);
      // Idle and done states of the sequencer
      assert (busy == (dut.state != 3'd0));
      if (dut.state == 3'd0 || dut.state == 3'd7) begin
        assert (list_count == '0 && !dut.entry_valid_q);
      end

      // Decision list entries still to come, for the induction step
      if (dut.state != 3'd0) assert (dut.fetch_addr <= dl_count);
      if (dut.state == 3'd1) begin
        assert (32'(dut.fetch_addr) == 32'(list_count) + 32'(dut.entry_valid_q));
      end
      if (dut.state >= 3'd2 && dut.state <= 3'd4) begin
        assert (32'(dut.entries_left) == 32'(dl_count) - 32'(dut.fetch_addr)
            + 32'(list_count) + 32'(dut.entry_valid_q));
      end
      if (dut.state == 3'd5 || dut.state == 3'd6) begin
        assert (list_count == '0 && !dut.entry_valid_q && dut.fetch_addr == dl_count);
      end
      if (prior_stall) begin
        assert (tvalid && tdata == prior_tdata && tlast == prior_tlast && tuser == prior_tuser);
      end
    end
  end
`endif

endmodule
