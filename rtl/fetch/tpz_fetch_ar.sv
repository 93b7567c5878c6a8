// Read planner of tpz_fetch. It walks pictures, row segments and planes and issues the AXI4
// read bursts. A segment gets its slots and its segment table entry before its first burst,
// and a picture is taken from tpz_ctl only when its first segment can start. Each row of a
// plane is one burst, or the plane is one long run when its rows are contiguous in memory.
module tpz_fetch_ar
  import tpz_pkg::*;
  import tpz_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    tpz_cfg_if.unit cfg,
    tpz_pic_if.sink pic,

    input  logic  [SlotW-1:0] free_count,
    input  slot_t             free_first,
    input  slot_t             free_second,
    output logic              seg_push,
    output seg_t              seg_entry,

    output logic [AxiAddrW-1:0] araddr,
    output logic [         7:0] arlen,
    output logic                arvalid,
    input  logic                arready,
    input  logic                burst_done
);

  typedef enum logic [1:0] {
    ArIdle,
    ArStart,
    ArPlane,
    ArBurst
  } ar_state_e;

  ar_state_e state_q;

  // Picture
  tag_t pic_tag_q;
  src_format_e format_q;
  logic bit_depth_10_q;
  qp_t qp_q;
  logic [CtuXW-1:0] last_col_q;
  logic [CtuYW-1:0] last_row_q;
  logic [EdgeCodeW-1:0] pic_width_code_q;
  logic [EdgeCodeW-1:0] pic_height_code_q;
  logic [15:0] stride_y_q;
  logic [15:0] stride_c_q;
  logic [AxiAddrW-1:0] row_base_y_q;
  logic [AxiAddrW-1:0] row_base_cb_q;
  logic [AxiAddrW-1:0] row_base_cr_q;
  logic [CtuXW-1:0] ctu_x_q;
  logic [CtuYW-1:0] ctu_y_q;
  logic take_picture;

  // Segment and plane
  logic seg_pair_q;
  logic [EdgeCodeW-1:0] seg_width_code_q;
  logic [EdgeCodeW-1:0] seg_height_code_q;
  plane_e plane_q;
  logic [AxiAddrW-1:0] burst_addr_q;
  logic [AxiAddrW-1:0] row_addr_q;
  logic [ChunkBeatsW-1:0] chunk_left_q;
  logic [RowW:0] rows_left_q;
  logic [RowBeatsW-1:0] plane_beats_q;
  logic [15:0] plane_stride_q;

  // Burst issue
  logic [OutstandingW-1:0] outstanding_q;
  logic [BurstBeatsW-1:0] to_boundary;
  logic [BurstBeatsW-1:0] burst_beats;
  logic chunk_end;
  logic load_burst;
  logic plane_end;
  logic row_end;
  logic pic_end;

  // Segment start
  logic cur_pair;
  logic seg_last_col;
  logic seg_last_row;
  logic start_segment;

  // Plane setup
  logic plane_chroma;
  logic [RowBeatsW-1:0] setup_beats;
  logic [15:0] setup_stride;
  logic [AxiAddrW-1:0] setup_base;
  logic [AxiAddrW-1:0] setup_offset;
  logic [AxiAddrW-1:0] setup_addr;
  logic setup_merged;
  logic [RowW:0] setup_rows;
  logic [ChunkBeatsW-1:0] setup_total;

  // Take a picture once its first segment can get its slots
  assign take_picture = (state_q == ArIdle) && pic.valid &&
      (free_count >= ((cfg.ring[pic.tag].width > WidthW'(CtuSize)) ? PairSlots : SingleSlot));
  assign pic.ready = take_picture;

  always_ff @(posedge clk) begin
    if (take_picture) begin
      pic_tag_q <= pic.tag;
      bit_depth_10_q <= cfg.ring[pic.tag].bit_depth_10;
      qp_q <= cfg.ring[pic.tag].qp;
      stride_y_q <= cfg.ring[pic.tag].stride_y;
      stride_c_q <= cfg.ring[pic.tag].stride_c;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      format_q <= FmtP010;
      last_col_q <= '0;
      last_row_q <= '0;
      pic_width_code_q <= '0;
      pic_height_code_q <= '0;
    end else if (take_picture) begin
      format_q <= cfg.ring[pic.tag].format;
      last_col_q <= CtuXW'((cfg.ring[pic.tag].width - 1'b1) >> CtuLog2);
      last_row_q <= CtuYW'((cfg.ring[pic.tag].height - 1'b1) >> CtuLog2);
      pic_width_code_q <= EdgeCodeW'((cfg.ring[pic.tag].width - 1'b1) >> 3);
      pic_height_code_q <= EdgeCodeW'((cfg.ring[pic.tag].height - 1'b1) >> 3);
    end
  end

  // Segment start
  assign cur_pair = ctu_x_q != last_col_q;
  assign seg_last_col = (ctu_x_q + CtuXW'(cur_pair)) == last_col_q;
  assign seg_last_row = ctu_y_q == last_row_q;
  assign start_segment = (state_q == ArStart) &&
      (free_count >= (cur_pair ? PairSlots : SingleSlot));

  assign seg_push = start_segment;
  always_comb begin
    seg_entry = '0;
    seg_entry.tag = pic_tag_q;
    seg_entry.ctu_x = ctu_x_q;
    seg_entry.ctu_y = ctu_y_q;
    seg_entry.qp = qp_q;
    seg_entry.first = (ctu_x_q == '0) && (ctu_y_q == '0);
    seg_entry.last = seg_last_col && seg_last_row;
    seg_entry.layout.pair = cur_pair;
    seg_entry.layout.slot_a = free_first;
    seg_entry.layout.slot_b = free_second;
    seg_entry.layout.format = format_q;
    seg_entry.layout.bit_depth_10 = bit_depth_10_q;
    seg_entry.layout.width_code = seg_last_col ? pic_width_code_q : FullCode;
    seg_entry.layout.height_code = seg_last_row ? pic_height_code_q : FullCode;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_pair_q <= 1'b0;
      seg_width_code_q <= '0;
      seg_height_code_q <= '0;
    end else if (start_segment) begin
      seg_pair_q <= cur_pair;
      seg_width_code_q <= seg_entry.layout.width_code;
      seg_height_code_q <= seg_entry.layout.height_code;
    end
  end

  // Plane setup
  assign plane_chroma = plane_q != PlaneY;
  assign setup_beats  = row_beats(format_q, seg_pair_q, plane_chroma, seg_width_code_q);
  assign setup_stride = plane_chroma ? stride_c_q : stride_y_q;
  assign setup_rows   = plane_last_row(plane_chroma, seg_height_code_q) + 1'b1;
  assign setup_total  = ChunkBeatsW'(setup_rows) * ChunkBeatsW'(setup_beats);
  assign setup_merged = setup_stride == {7'd0, setup_beats, 4'd0};

  always_comb begin
    case (plane_q)
      PlaneY:  setup_base = row_base_y_q;
      PlaneC1: setup_base = row_base_cb_q;
      PlaneC2: setup_base = row_base_cr_q;
      default: setup_base = row_base_y_q;
    endcase
  end

  // Column offset of the segment: 1, 2 or 4 bytes per luma column
  always_comb begin
    if (format_q == FmtP010) setup_offset = AxiAddrW'(ctu_x_q) << (CtuLog2 + 1);
    else if (plane_chroma) setup_offset = AxiAddrW'(ctu_x_q) << (CtuLog2 - 1);
    else setup_offset = AxiAddrW'(ctu_x_q) << CtuLog2;
  end

  assign setup_addr = setup_base + setup_offset;

  // Burst length: the rest of the chunk, cut at the next 4 KB boundary
  assign to_boundary = MaxBurstBeats - BurstBeatsW'(burst_addr_q[11:4]);
  assign burst_beats = (ChunkBeatsW'(to_boundary) < chunk_left_q) ?
      to_boundary : BurstBeatsW'(chunk_left_q);
  assign chunk_end = ChunkBeatsW'(burst_beats) == chunk_left_q;
  assign plane_end = chunk_end && (rows_left_q == (RowW + 1)'(1'b1));
  assign row_end = seg_last_col;
  assign pic_end = seg_last_col && seg_last_row;

  assign load_burst = (state_q == ArBurst) && (!arvalid || arready) &&
      ((outstanding_q < OutstandingW'(MaxOutstanding)) || burst_done);

  // Walk of the current plane. A burst that ends before its chunk was cut at a 4 KB
  // boundary, so the next one starts on that boundary without a wide add.
  always_ff @(posedge clk) begin
    if (state_q == ArPlane) begin
      burst_addr_q <= setup_addr;
      row_addr_q <= setup_addr;
      plane_beats_q <= setup_beats;
      plane_stride_q <= setup_stride;
    end else if (load_burst) begin
      if (chunk_end) begin
        burst_addr_q <= row_addr_q + AxiAddrW'(plane_stride_q);
        row_addr_q   <= row_addr_q + AxiAddrW'(plane_stride_q);
      end else begin
        burst_addr_q <= {burst_addr_q[AxiAddrW-1:12] + 1'b1, 12'd0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_left_q <= '0;
      rows_left_q  <= '0;
    end else if (state_q == ArPlane) begin
      chunk_left_q <= setup_merged ? setup_total : ChunkBeatsW'(setup_beats);
      rows_left_q  <= setup_merged ? (RowW + 1)'(1'b1) : setup_rows;
    end else if (load_burst) begin
      if (chunk_end) begin
        chunk_left_q <= ChunkBeatsW'(plane_beats_q);
        rows_left_q  <= rows_left_q - 1'b1;
      end else begin
        chunk_left_q <= chunk_left_q - ChunkBeatsW'(to_boundary);
      end
    end
  end

  // AR register
  always_ff @(posedge clk) begin
    if (load_burst) begin
      araddr <= burst_addr_q;
      arlen  <= 8'(burst_beats - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (load_burst) arvalid <= 1'b1;
      else if (arready) arvalid <= 1'b0;
      outstanding_q <= outstanding_q + OutstandingW'(load_burst) - OutstandingW'(burst_done);
    end
  end

  // Picture, segment and plane sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ArIdle;
      plane_q <= PlaneY;
      ctu_x_q <= '0;
      ctu_y_q <= '0;
    end else begin
      case (state_q)
        ArIdle: begin
          if (take_picture) begin
            state_q <= ArStart;
            ctu_x_q <= '0;
            ctu_y_q <= '0;
          end
        end
        ArStart: begin
          if (start_segment) begin
            state_q <= ArPlane;
            plane_q <= PlaneY;
          end
        end
        ArPlane: state_q <= ArBurst;
        ArBurst: begin
          if (load_burst && plane_end) begin
            if (!is_last_plane(format_q, plane_q)) begin
              state_q <= ArPlane;
              plane_q <= next_plane(plane_q);
            end else if (pic_end) begin
              state_q <= ArIdle;
            end else begin
              state_q <= ArStart;
              if (row_end) begin
                ctu_x_q <= '0;
                ctu_y_q <= ctu_y_q + 1'b1;
              end else begin
                ctu_x_q <= ctu_x_q + CtuXW'(2'd2);
              end
            end
          end
        end
        default: state_q <= ArIdle;
      endcase
    end
  end

  // Row bases of the current CTU row
  always_ff @(posedge clk) begin
    if (take_picture) begin
      row_base_y_q  <= cfg.ring[pic.tag].base_y;
      row_base_cb_q <= cfg.ring[pic.tag].base_cb;
      row_base_cr_q <= cfg.ring[pic.tag].base_cr;
    end else if (load_burst && plane_end && row_end && is_last_plane(format_q, plane_q)) begin
      row_base_y_q  <= row_base_y_q + (AxiAddrW'(stride_y_q) << CtuLog2);
      row_base_cb_q <= row_base_cb_q + (AxiAddrW'(stride_c_q) << (CtuLog2 - 1));
      row_base_cr_q <= row_base_cr_q + (AxiAddrW'(stride_c_q) << (CtuLog2 - 1));
    end
  end

endmodule
