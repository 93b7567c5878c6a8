// Fetch read-data side: follows the segment table in the order the bursts were issued,
// converts every beat to internal samples and assembles one CTU row at a time. A finished
// row is padded on the right and handed to the lane of its CTU in the next cycle. A beat
// that would finish a row for a lane that is still busy is held off with rready.
module tpz_fetch_rx
  import tpz_pkg::*;
  import tpz_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                       seg_valid,
    input  seg_layout_t                seg,
    output logic                       seg_data_done,
    input  logic        [AxiDataW-1:0] rdata,
    input  logic                       rvalid,
    output logic                       rready,
    input  logic        [         1:0] lane_blocked,

    output logic                                    hand_valid,
    output logic                                    hand_lane,
    output row_kind_e                               hand_kind,
    output logic      [      RowW-1:0]              hand_row,
    output logic                                    hand_pad,
    output logic                                    hand_ctu_end,
    output slot_t                                   hand_slot,
    output logic      [RowSamples-1:0][SampleW-1:0] hand_data
);

  // Beat position
  plane_e plane_q;
  logic [RowW-1:0] row_q;
  logic [RowBeatsW-1:0] beat_q;

  logic chroma;
  logic [EdgeCodeW-1:0] first_width_code;
  logic [RowBeatsW-1:0] beats_a;
  logic [RowBeatsW-1:0] beats_row;
  logic in_b;
  logic [RowBeatsW-1:0] part_beat;
  logic part_end;
  logic row_end;
  logic plane_row_end;
  logic plane_last;
  logic accept;

  // Samples
  logic [15:0][SampleW-1:0] planar_samples;
  logic [7:0][SampleW-1:0] p010_samples;
  logic [RowSamples-1:0][SampleW-1:0] row_samples_q;
  logic [EdgeCodeW-1:0] hand_width_code_q;
  sample_t pad_low;
  sample_t pad_high;

  assign chroma = plane_q != PlaneY;
  assign first_width_code = seg.pair ? FullCode : seg.width_code;
  assign beats_a = RowBeatsW'(part_beats(seg.format, chroma, first_width_code));
  assign beats_row = row_beats(seg.format, seg.pair, chroma, seg.width_code);
  assign in_b = seg.pair && (beat_q >= beats_a);
  assign part_beat = in_b ? beat_q - beats_a : beat_q;
  assign row_end = beat_q == beats_row - 1'b1;
  assign part_end = row_end || (beat_q == beats_a - 1'b1);
  assign plane_row_end = row_q == plane_last_row(chroma, seg.height_code);
  assign plane_last = is_last_plane(seg.format, plane_q);

  // Hold the beat off only when it would finish a row that its lane cannot take yet. A beat
  // with no burst outstanding is taken and dropped.
  assign rready = rst_n && !(seg_valid && part_end && lane_blocked[in_b]);
  assign accept = rvalid && rready && seg_valid;
  assign seg_data_done = accept && row_end && plane_row_end && plane_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plane_q <= PlaneY;
      row_q   <= '0;
      beat_q  <= '0;
    end else if (accept) begin
      if (!row_end) begin
        beat_q <= beat_q + 1'b1;
      end else begin
        beat_q <= '0;
        if (!plane_row_end) begin
          row_q <= row_q + 1'b1;
        end else begin
          row_q   <= '0;
          plane_q <= plane_last ? PlaneY : next_plane(plane_q);
        end
      end
    end
  end

  // Sample conversion. The rounded 8-bit value of the top P010 codes is 256 and is clamped.
  always_comb begin
    for (int j = 0; j < 16; j++) begin
      logic [7:0] s8;
      s8 = rdata[8*j+:8];
      planar_samples[j] = seg.bit_depth_10 ? {s8, 2'b00} : {2'b00, s8};
    end
    for (int j = 0; j < 8; j++) begin
      logic [SampleW-1:0] s10;
      logic [  SampleW:0] rounded;
      s10 = rdata[16*j+6+:SampleW];
      rounded = ({1'b0, s10} + 11'd2) >> 2;
      if (seg.bit_depth_10) p010_samples[j] = s10;
      else p010_samples[j] = (rounded > 11'd255) ? SampleW'(255) : SampleW'(rounded);
    end
  end

  // Row assembly: luma fills samples 0..63, Cb or planar Cr fills 0..31, P010 Cr fills 32..63
  always_ff @(posedge clk) begin
    if (accept) begin
      for (int unsigned i = 0; i < RowSamples; i++) begin
        if (seg.format == FmtPlanar8) begin
          if (RowBeatsW'(i / 16) == part_beat && (!chroma || i < 32)) begin
            row_samples_q[i] <= planar_samples[i%16];
          end
        end else if (!chroma) begin
          if (RowBeatsW'(i / 8) == part_beat) row_samples_q[i] <= p010_samples[i%8];
        end else begin
          if (RowBeatsW'((i % 32) / 4) == part_beat) begin
            row_samples_q[i] <= p010_samples[2*(i%4)+(i/32)];
          end
        end
      end
    end
  end

  // Handoff of a finished row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hand_valid <= 1'b0;
    end else begin
      hand_valid <= accept && part_end;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && part_end) begin
      hand_lane <= in_b;
      hand_row <= row_q;
      hand_pad <= plane_row_end;
      hand_ctu_end <= plane_row_end && plane_last;
      hand_slot <= in_b ? seg.slot_b : seg.slot_a;
      hand_width_code_q <= in_b ? seg.width_code : first_width_code;
      case (plane_q)
        PlaneY:  hand_kind <= RowY;
        PlaneC1: hand_kind <= (seg.format == FmtP010) ? RowCbCr : RowCb;
        PlaneC2: hand_kind <= RowCr;
        default: hand_kind <= RowY;
      endcase
    end
  end

  // Right-edge padding repeats the last column inside the picture. A planar row can hold
  // samples past that column from the partial last beat, and they are replaced as well.
  always_comb begin
    pad_low  = row_samples_q[{1'b0, hand_width_code_q, 2'b11}];
    pad_high = row_samples_q[{1'b1, hand_width_code_q, 2'b11}];
    if (hand_kind == RowY) pad_low = row_samples_q[{hand_width_code_q, 3'b111}];
    for (int unsigned i = 0; i < RowSamples; i++) begin
      hand_data[i] = row_samples_q[i];
      if (hand_kind == RowY) begin
        if ((i / 8) > hand_width_code_q) hand_data[i] = pad_low;
      end else if (((i % 32) / 4) > hand_width_code_q) begin
        hand_data[i] = (i < 32) ? pad_low : pad_high;
      end
    end
  end

endmodule
