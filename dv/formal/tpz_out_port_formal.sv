// Proof wrapper for the stream output stage of tpz_out and its beat FIFO.
// The builder side follows the credit rule (issue only with a credit, push only a beat
// that was issued) and may push any time after the issue. The sink stalls at random.
// One pushed beat, picked by the solver with watch, is followed to the stream to show order.
module tpz_out_port_formal
  import tpz_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               issue,
    input logic               push,
    input logic [StreamW-1:0] push_data,
    input logic               push_last,
    input logic [ TuserW-1:0] push_user,
    input logic               push_pic_end,
    input logic               tready,
    input logic               watch
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned HeldW = 4;
  localparam int unsigned PtrW = $clog2(Depth);

  logic credit_ok;
  logic [StreamW-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [TuserW-1:0] tuser;
  logic pic_end_sent;

  tpz_out_port #(
      .Depth(Depth)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .credit_ok   (credit_ok),
      .push        (push),
      .push_data   (push_data),
      .push_last   (push_last),
      .push_user   (push_user),
      .push_pic_end(push_pic_end),
      .tdata       (tdata),
      .tvalid      (tvalid),
      .tready      (tready),
      .tlast       (tlast),
      .tuser       (tuser),
      .pic_end_sent(pic_end_sent)
  );

`ifdef FORMAL
  typedef struct packed {
    logic pic_end;
    logic [TuserW-1:0] user;
    logic last;
    logic [StreamW-1:0] data;
  } beat_t;

  logic started = 1'b0;
  logic [HeldW-1:0] issued;
  logic [HeldW-1:0] held;
  logic taken;
  logic fifo_push;
  logic fifo_pop;
  logic [CountW-1:0] fifo_count;

  logic prior_stall;
  logic [StreamW-1:0] prior_tdata;
  logic prior_tlast;
  logic [TuserW-1:0] prior_tuser;

  logic watching;
  logic [HeldW-1:0] ahead;
  logic [StreamW-1:0] watched_data;
  logic watched_last;
  logic [TuserW-1:0] watched_user;
  beat_t stored;

  assign taken = tvalid && tready;
  assign stored = dut.u_buffer.entries[dut.u_buffer.read_ptr+PtrW'(ahead-HeldW'(tvalid))];
  assign fifo_push = dut.u_buffer.push;
  assign fifo_pop = dut.u_buffer.pop;
  assign fifo_count = dut.u_buffer.count;

  // Beats issued and not pushed, and beats held in the port
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      issued <= '0;
      held <= '0;
    end else begin
      issued <= issued + HeldW'(issue) - HeldW'(push);
      held <= held + HeldW'(push) - HeldW'(taken);
    end
  end

  // Environment
  always_comb begin
    if (!started) assume (!rst_n);
    if (issue) assume (credit_ok);
    if (push) assume (issued != '0);
  end

  // The watched beat and the beats still ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (!watching && watch && push) begin
      watching <= 1'b1;
      ahead <= held - HeldW'(taken);
      watched_data <= push_data;
      watched_last <= push_last;
      watched_user <= push_user;
    end else if (watching && taken) begin
      if (ahead == '0) watching <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    prior_stall <= rst_n && tvalid && !tready;
    prior_tdata <= tdata;
    prior_tlast <= tlast;
    prior_tuser <= tuser;
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // FIFO bounds
      assert (fifo_count <= CountW'(Depth));
      if (fifo_push && !fifo_pop) assert (fifo_count != CountW'(Depth));
      if (fifo_pop) assert (fifo_count != '0);
      assert (held == HeldW'(fifo_count) + HeldW'(tvalid));
      assert (issued <= HeldW'(Depth) && dut.credit <= CountW'(Depth));
      assert (HeldW'(dut.credit) + issued + HeldW'(fifo_count) == HeldW'(Depth));
      assert (dut.u_buffer.write_ptr == dut.u_buffer.read_ptr + PtrW'(fifo_count));

      // Order kept
      if (watching) assert (ahead < held);
      if (watching && ahead == '0 && tvalid) begin
        assert (tdata == watched_data && tlast == watched_last && tuser == watched_user);
      end
      if (watching && ahead >= HeldW'(tvalid)) begin
        assert (stored.data == watched_data && stored.last == watched_last);
        assert (stored.user == watched_user);
      end

      // Beat held until taken
      if (prior_stall) begin
        assert (tvalid && tdata == prior_tdata && tlast == prior_tlast && tuser == prior_tuser);
      end
    end
    if (!rst_n) assert (!tvalid);
  end
`endif

endmodule
