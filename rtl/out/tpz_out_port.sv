// AXI4-Stream output stage with a credit-managed beat buffer
module tpz_out_port
  import tpz_pkg::*;
#(
    parameter  int unsigned Depth   = 4,
    localparam int unsigned CreditW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic issue,
    output logic credit_ok,

    input logic               push,
    input logic [StreamW-1:0] push_data,
    input logic               push_last,
    input logic [ TuserW-1:0] push_user,
    input logic               push_pic_end,

    output logic [StreamW-1:0] tdata,
    output logic               tvalid,
    input  logic               tready,
    output logic               tlast,
    output logic [ TuserW-1:0] tuser,
    output logic               pic_end_sent
);

  typedef struct packed {
    logic pic_end;
    logic [TuserW-1:0] user;
    logic last;
    logic [StreamW-1:0] data;
  } beat_t;

  beat_t push_beat;
  beat_t head_beat;
  logic buffer_empty;
  logic load;

  logic [CreditW-1:0] credit;
  logic valid_q;
  logic pic_end_q;

  assign push_beat = {push_pic_end, push_user, push_last, push_data};

  // The output register reloads whenever it is empty or its beat is taken
  assign load = !buffer_empty && (!valid_q || tready);

  tpz_fifo #(
      .Width($bits(beat_t)),
      .Depth(Depth)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_beat),
      .pop      (load),
      .head     (head_beat),
      .empty    (buffer_empty),
      // Credits keep this FIFO from filling, so its full flag is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .full     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Beat credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= CreditW'(Depth);
    end else begin
      credit <= credit - CreditW'(issue) + CreditW'(load);
    end
  end

  assign credit_ok = credit != '0;

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      tlast     <= 1'b0;
      tuser     <= '0;
      pic_end_q <= 1'b0;
    end else if (load) begin
      valid_q   <= 1'b1;
      tlast     <= head_beat.last;
      tuser     <= head_beat.user;
      pic_end_q <= head_beat.pic_end;
    end else if (tready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) tdata <= head_beat.data;
  end

  // The synchronous clear only lands at the end of the first reset cycle, so tvalid is also
  // gated with rst_n to keep the stream quiet for the whole reset.
  assign tvalid = valid_q && rst_n;

  assign pic_end_sent = tvalid && tready && pic_end_q;

endmodule
