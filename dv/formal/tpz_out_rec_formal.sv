// Proof wrapper for the reconstruction packet builder of tpz_out.
// We show that the builder keeps the credit rule that the stream stage proof assumes, so
// its beat FIFO never overflows or underflows and the stream holds every beat until taken.
// The CTU control follows tpz_out: one CTU at a time, sizes held until finish.
module tpz_out_rec_formal
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic                 finish,
    input logic [ WidthW-1:0]   width_left,
    input logic [HeightW-1:0]   height_left,
    input logic [StreamW-1:0]   header,
    input logic [ TuserW-1:0]   user,
    input logic                 pic_end,
    input logic [BlkReconW-1:0] recon_rdata,
    input logic                 tready
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic done;
  logic recon_en;
  logic [FsAddrW-1:0] recon_addr;
  logic [StreamW-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [TuserW-1:0] tuser;
  logic pic_end_sent;

  tpz_out_rec dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .finish      (finish),
      .width_left  (width_left),
      .height_left (height_left),
      .header      (header),
      .user        (user),
      .pic_end     (pic_end),
      .done        (done),
      .recon_en    (recon_en),
      .recon_addr  (recon_addr),
      .recon_rdata (recon_rdata),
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
  logic [WidthW-1:0] prior_width;
  logic [HeightW-1:0] prior_height;
  logic prior_issue;
  logic prior_stall;
  logic [StreamW-1:0] prior_tdata;
  logic prior_tlast;
  logic [TuserW-1:0] prior_tuser;
  logic [CountW-1:0] fifo_count;

  assign fifo_count = dut.u_port.u_buffer.count;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    prior_start <= start;
    prior_width <= width_left;
    prior_height <= height_left;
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
    if (busy && !prior_start) assume (width_left == prior_width && height_left == prior_height);
    assume (width_left >= WidthW'(16) && width_left[3:0] == '0);
    assume (height_left >= HeightW'(16) && height_left[3:0] == '0);
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      if (dut.issue) assert (dut.credit_ok);
      assert (dut.u_port.push == prior_issue);
      assert (32'(dut.u_port.credit) + 32'(dut.u_port.push) + 32'(fifo_count) == Depth);
      assert (fifo_count <= CountW'(Depth));
      if (dut.u_port.u_buffer.push && !dut.u_port.u_buffer.pop) begin
        assert (fifo_count != CountW'(Depth));
      end
      if (dut.u_port.u_buffer.pop) assert (fifo_count != '0);
      if (prior_stall) begin
        assert (tvalid && tdata == prior_tdata && tlast == prior_tlast && tuser == prior_tuser);
      end
    end
  end
`endif

endmodule
