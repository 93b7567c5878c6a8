// Reconstructed neighbour samples of one component plane.
// The picture-wide above line sits in RAM and is copied into a local above
// buffer at CTU start and written back from it at CTU end. Inside the CTU the
// above buffer and the left column keep the edge of the last block coded over
// each column and row, and the above-left corners live in a buffer indexed by
// the diagonal x - y, where no later block can overwrite them too early.
module tpz_tree_nbr
  import tpz_pkg::*;
#(
    parameter int PlaneCtu = 64,
    parameter int LineWords = 256,
    localparam int WinSamples = 64,
    localparam int EdgeSamples = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic             load_start,
    input  logic             store_start,
    input  logic [CtuXW-1:0] ctu_x,
    output logic             busy,

    input  logic [           3:0]              win_x4,
    input  logic [           3:0]              win_y4,
    output logic [WinSamples-1:0][SampleW-1:0] win_left,
    output logic [WinSamples-1:0][SampleW-1:0] win_above,
    output logic [   SampleW-1:0]              win_corner,

    input logic                                upd_valid,
    input logic [            3:0]              upd_x4,
    input logic [            3:0]              upd_y4,
    input logic [            2:0]              upd_log2,
    input logic [EdgeSamples-1:0][SampleW-1:0] upd_bottom,
    input logic [EdgeSamples-1:0][SampleW-1:0] upd_right
);

  localparam int Units = PlaneCtu / 4;
  localparam int AboveLen = 2 * PlaneCtu;
  localparam int WordSamples = 16;
  localparam int LoadWords = AboveLen / WordSamples;
  localparam int StoreWords = PlaneCtu / WordSamples;
  localparam int StoreShift = $clog2(StoreWords);
  localparam int LineAddrW = $clog2(LineWords);
  localparam int DiagLen = 2 * Units - 1;
  localparam int CountW = $clog2(LoadWords + 1);

  localparam logic [CountW-1:0] LastLoad = CountW'(unsigned'(LoadWords - 1));
  localparam logic [CountW-1:0] LastStore = CountW'(unsigned'(StoreWords - 1));

  typedef enum logic [2:0] {
    StIdle,
    StLoad,
    StDrain,
    StInit,
    StStore
  } state_e;

  state_e state;
  logic [CountW-1:0] word_count;
  logic read_valid;
  logic [CountW-1:0] read_word;

  sample_t above_buf[AboveLen];
  sample_t left_buf[PlaneCtu];
  sample_t diag_buf[DiagLen];
  sample_t corner_next;

  logic ram_en;
  logic ram_we;
  logic [LineAddrW-1:0] ram_addr;
  logic [WordSamples-1:0][SampleW-1:0] ram_wdata;
  logic [WordSamples-1:0][SampleW-1:0] ram_rdata;
  logic [LineAddrW-1:0] line_base;

  assign busy = state != StIdle;
  assign line_base = LineAddrW'(ctu_x) << StoreShift;

  // Transfer sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= StIdle;
      word_count <= '0;
      read_valid <= 1'b0;
      read_word  <= '0;
    end else begin
      read_valid <= state == StLoad;
      read_word  <= word_count;
      case (state)
        StIdle: begin
          word_count <= '0;
          if (load_start) state <= StLoad;
          else if (store_start) state <= StStore;
        end
        StLoad: begin
          word_count <= word_count + 1'b1;
          if (word_count == LastLoad) state <= StDrain;
        end
        StDrain: state <= StInit;
        StInit:  state <= StIdle;
        StStore: begin
          word_count <= word_count + 1'b1;
          if (word_count == LastStore) state <= StIdle;
        end
        default: state <= StIdle;
      endcase
    end
  end

  always_comb begin
    ram_en   = state == StLoad || state == StStore;
    ram_we   = state == StStore;
    ram_addr = line_base + LineAddrW'(word_count);
    for (int k = 0; k < WordSamples; k++) begin
      ram_wdata[k] = above_buf[int'(word_count)*WordSamples+k];
    end
  end

  tpz_ram_1rw #(
      .Depth(LineWords),
      .Width(WordSamples * SampleW)
  ) u_line (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Above buffer
  always_ff @(posedge clk) begin
    for (int e = 0; e < AboveLen; e++) begin
      if (read_valid && e / WordSamples == int'(read_word)) begin
        above_buf[e] <= ram_rdata[e%WordSamples];
      end else if (upd_valid && e < PlaneCtu && e >= 4 * int'(upd_x4)
                   && e < 4 * int'(upd_x4) + (1 << upd_log2)) begin
        above_buf[e] <= upd_bottom[e-4*int'(upd_x4)];
      end
    end
  end

  // Left column
  always_ff @(posedge clk) begin
    for (int e = 0; e < PlaneCtu; e++) begin
      if (upd_valid && e >= 4 * int'(upd_y4) && e < 4 * int'(upd_y4) + (1 << upd_log2)) begin
        left_buf[e] <= upd_right[e-4*int'(upd_y4)];
      end
    end
  end

  // Corners by diagonal
  // At CTU start the top edge comes from the above line, the left edge from
  // the previous CTU and the CTU corner from the sample saved one CTU earlier,
  // because the CTU to the left has overwritten that line position by now.
  always_ff @(posedge clk) begin
    if (state == StInit) begin
      for (int e = 0; e < DiagLen; e++) begin
        if (e > Units - 1) diag_buf[e] <= above_buf[4*(e-Units+1)-1];
        else if (e == Units - 1) diag_buf[e] <= corner_next;
        else diag_buf[e] <= left_buf[4*(Units-1-e)-1];
      end
      corner_next <= above_buf[PlaneCtu-1];
    end else if (upd_valid) begin
      for (int e = 0; e < DiagLen; e++) begin
        int diag;
        int diag0;
        int span;
        diag  = e - Units + 1;
        diag0 = int'(upd_x4) - int'(upd_y4);
        span  = 1 << (int'(upd_log2) - 2);
        if (diag <= diag0 && diag > diag0 - span) begin
          diag_buf[e] <= upd_bottom[4*(diag-diag0+span-1)+3];
        end else if (diag > diag0 && diag < diag0 + span) begin
          diag_buf[e] <= upd_right[4*(diag0+span-1-diag)+3];
        end
      end
    end
  end

  // Window of the requested block
  always_comb begin
    for (int k = 0; k < WinSamples; k++) begin
      win_left[k]  = '0;
      win_above[k] = '0;
      if (4 * int'(win_y4) + k < PlaneCtu) win_left[k] = left_buf[4*int'(win_y4)+k];
      if (4 * int'(win_x4) + k < AboveLen) win_above[k] = above_buf[4*int'(win_x4)+k];
    end
    win_corner = diag_buf[int'(win_x4)-int'(win_y4)+Units-1];
  end

endmodule
