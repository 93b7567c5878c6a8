// Reconstruction packet builder.
// After the header we walk the luma, Cb and Cr rows of the part of the CTU inside the picture
// and read one final store word per beat, keeping the row of four samples the beat carries.
module tpz_out_rec
  import tpz_pkg::*;
#(
    localparam int unsigned BeatDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // CTU control, held from the cycle after start until finish
    input  logic               start,
    input  logic               finish,
    input  logic [ WidthW-1:0] width_left,
    input  logic [HeightW-1:0] height_left,
    input  logic [StreamW-1:0] header,
    input  logic [ TuserW-1:0] user,
    input  logic               pic_end,
    output logic               done,

    // Final store reads
    output logic                 recon_en,
    output logic [  FsAddrW-1:0] recon_addr,
    input  logic [BlkReconW-1:0] recon_rdata,

    // Reconstruction stream
    output logic [StreamW-1:0] tdata,
    output logic               tvalid,
    input  logic               tready,
    output logic               tlast,
    output logic [ TuserW-1:0] tuser,
    output logic               pic_end_sent
);

  typedef enum logic [2:0] {
    ReconIdle,
    ReconHeader,
    ReconLuma,
    ReconCb,
    ReconCr,
    ReconDone
  } recon_state_e;

  recon_state_e state;
  recon_state_e state_next;

  logic [4:0] width4;
  logic [6:0] height;
  logic [3:0] luma_last_col;
  logic [5:0] luma_last_row;
  logic [2:0] chroma_last_col;
  logic [4:0] chroma_last_row;

  logic [3:0] col;
  logic [5:0] row;
  logic row_end;
  logic plane_end;

  logic credit_ok;
  logic issue;
  logic issue_sample;
  logic issue_last;

  logic beat_valid_q;
  logic beat_sample_q;
  logic beat_last_q;
  logic beat_pic_end_q;
  logic [TuserW-1:0] beat_user_q;
  logic [1:0] beat_row_q;
  logic [4*SampleW-1:0] row_samples;
  logic [StreamW-1:0] push_word;

  // Visible part of the CTU
  assign width4 = width_left >= WidthW'(CtuSize) ? 5'(CtuSize / 4) : width_left[6:2];
  assign height = height_left >= HeightW'(CtuSize) ? 7'(CtuSize) : 7'(height_left);

  always_ff @(posedge clk) begin
    if (state == ReconHeader) begin
      luma_last_col   <= 4'(width4 - 5'd1);
      luma_last_row   <= 6'(height - 7'd1);
      chroma_last_col <= 3'(width4[4:1] - 4'd1);
      chroma_last_row <= 5'(height[6:1] - 6'd1);
    end
  end

  // Row walk
  always_comb begin
    if (state == ReconLuma) begin
      row_end   = col == luma_last_col;
      plane_end = row_end && row == luma_last_row;
    end else begin
      row_end   = col[2:0] == chroma_last_col;
      plane_end = row_end && row[4:0] == chroma_last_row;
    end
  end

  always_comb begin
    if (state == ReconCb) recon_addr = FsAddrW'(FsCbBase) + FsAddrW'({row[4:2], col[2:0]});
    else if (state == ReconCr) recon_addr = FsAddrW'(FsCrBase) + FsAddrW'({row[4:2], col[2:0]});
    else recon_addr = FsAddrW'({row[5:2], col});
  end

  always_comb begin
    state_next   = state;
    issue        = 1'b0;
    issue_sample = 1'b0;
    issue_last   = 1'b0;

    case (state)
      ReconIdle: begin
        if (start) state_next = ReconHeader;
      end

      ReconHeader: begin
        if (credit_ok) begin
          issue      = 1'b1;
          state_next = ReconLuma;
        end
      end

      ReconLuma, ReconCb, ReconCr: begin
        if (credit_ok) begin
          issue        = 1'b1;
          issue_sample = 1'b1;
          if (plane_end) begin
            if (state == ReconLuma) state_next = ReconCb;
            else if (state == ReconCb) state_next = ReconCr;
            else begin
              issue_last = 1'b1;
              state_next = ReconDone;
            end
          end
        end
      end

      ReconDone: begin
        if (finish) state_next = ReconIdle;
      end

      default: state_next = ReconIdle;
    endcase
  end

  assign recon_en = issue_sample;
  assign done = state == ReconDone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ReconIdle;
      col   <= '0;
      row   <= '0;
    end else begin
      state <= state_next;
      if (issue_sample) begin
        if (plane_end) begin
          col <= '0;
          row <= '0;
        end else if (row_end) begin
          col <= '0;
          row <= row + 1'b1;
        end else begin
          col <= col + 1'b1;
        end
      end
    end
  end

  // Beat assembly, one cycle after the issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      beat_sample_q  <= issue_sample;
      beat_last_q    <= issue_last;
      beat_pic_end_q <= issue_last && pic_end;
      beat_user_q    <= user;
      beat_row_q     <= row[1:0];
    end
  end

  always_comb begin
    case (beat_row_q)
      2'd0: row_samples = recon_rdata[0+:4*SampleW];
      2'd1: row_samples = recon_rdata[4*SampleW+:4*SampleW];
      2'd2: row_samples = recon_rdata[8*SampleW+:4*SampleW];
      default: row_samples = recon_rdata[12*SampleW+:4*SampleW];
    endcase
  end

  always_comb begin
    push_word = header;
    if (beat_sample_q) begin
      for (int unsigned k = 0; k < 4; k++) begin
        push_word[16*k+:16] = 16'(row_samples[SampleW*k+:SampleW]);
      end
    end
  end

  tpz_out_port #(
      .Depth(BeatDepth)
  ) u_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .credit_ok   (credit_ok),
      .push        (beat_valid_q),
      .push_data   (push_word),
      .push_last   (beat_last_q),
      .push_user   (beat_user_q),
      .push_pic_end(beat_pic_end_q),
      .tdata       (tdata),
      .tvalid      (tvalid),
      .tready      (tready),
      .tlast       (tlast),
      .tuser       (tuser),
      .pic_end_sent(pic_end_sent)
  );

endmodule
