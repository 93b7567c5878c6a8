// Intra prediction of a 4x4 loop job in two cycles. The references come in
// spliced and substituted, so we only pick, per sample, what the mode needs from
// its 17 references: in the start cycle the positions along the angular
// reference, which depend on the mode alone, and in the next the sample values.
module tpz_rdo_pred4
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  ctx_t                    ctx_in,
    input  mode_t                   mode_in,
    input  logic                    luma_in,
    input  logic                    bit_depth_10_in,
    input  sample_t [ LoopRefs-1:0] refs_in,
    input  sample_t [BeatElems-1:0] orig_in,
    output beat_t                   beat_out,
    output sample_t [BeatElems-1:0] pred_out,
    output sample_t [BeatElems-1:0] orig_out
);

  localparam int unsigned SelW = 5;
  localparam int unsigned ExtLow = 4;
  localparam int unsigned ExtLen = 14;

  typedef enum logic [1:0] {
    KindPlanar,
    KindDc,
    KindAngular
  } kind_e;

  // Reference index of angular position i (ext[i + ExtLow], i = -4 .. 9). Left
  // sample y is refs[7 - y], the corner refs[8] and above sample x refs[9 + x].
  function automatic logic [ExtLen-1:0][SelW-1:0] ext_select(input mode_t mode);
    logic [ExtLen-1:0][SelW-1:0] select;
    logic vertical;
    logic signed [13:0] inverse;
    logic signed [20:0] product;
    logic [12:0] side;
    vertical = mode >= 6'd18;
    inverse  = inv_angle(mode);
    for (int i = -int'(ExtLow); i < int'(ExtLen) - int'(ExtLow); i++) begin
      product = 21'(i) * 21'(inverse) + 21'sd128;
      side = 13'(product >>> 8);
      if (side > 13'd8) side = 13'd8;
      if (side == 13'd0) side = 13'd1;
      if (i == 0) select[i+ExtLow] = SelW'(8);
      else if (i > 8) select[i+ExtLow] = SelW'(8);
      else if (i > 0) select[i+ExtLow] = vertical ? SelW'(8 + i) : SelW'(8 - i);
      else select[i+ExtLow] = vertical ? SelW'(8 - side) : SelW'(8 + side);
    end
    return select;
  endfunction

  // Mode setup in the start cycle
  typedef struct packed {
    logic  valid;
    ctx_t  ctx;
    kind_e kind;
    logic  luma;
    logic  bit_depth_10;
    logic  dc_filter;
    logic  hor_filter;
    logic  ver_filter;
  } setup_t;

  setup_t setup_q;
  sample_t [LoopRefs-1:0] refs_q;
  sample_t [BeatElems-1:0] orig_q;
  logic [BeatElems-1:0][SelW-1:0] near_q;
  logic [BeatElems-1:0][SelW-1:0] far_q;
  logic [BeatElems-1:0][4:0] frac_q;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_q.valid <= 1'b0;
    else setup_q.valid <= start;
    setup_q.ctx <= ctx_in;
    if (mode_in == ModePlanar) setup_q.kind <= KindPlanar;
    else if (mode_in == ModeDc) setup_q.kind <= KindDc;
    else setup_q.kind <= KindAngular;
    setup_q.luma <= luma_in;
    setup_q.bit_depth_10 <= bit_depth_10_in;
    setup_q.dc_filter <= luma_in && mode_in == ModeDc;
    setup_q.hor_filter <= luma_in && mode_in == ModeHor;
    setup_q.ver_filter <= luma_in && mode_in == ModeVer;
    refs_q <= refs_in;
    orig_q <= orig_in;
  end

  always_ff @(posedge clk) begin
    logic [ExtLen-1:0][SelW-1:0] select;
    logic vertical;
    logic signed [6:0] angle;
    select = ext_select(mode_in);
    vertical = mode_in >= 6'd18;
    angle = pred_angle(mode_in);
    for (int e = 0; e < BeatElems; e++) begin
      logic [2:0] along;
      logic [1:0] across;
      logic signed [9:0] projection;
      logic [3:0] idx;
      along = vertical ? 3'(e / 4) + 3'd1 : 3'(e % 4) + 3'd1;
      across = vertical ? 2'(e % 4) : 2'(e / 4);
      projection = 10'(signed'({1'b0, along})) * 10'(angle);
      idx = 4'(10'(projection >>> 5) + 10'(across) + 10'd1 + 10'(ExtLow));
      near_q[e] <= select[idx];
      far_q[e]  <= select[idx+4'd1];
      frac_q[e] <= projection[4:0];
    end
  end

  // Prediction of the block
  localparam int unsigned WideW = SampleW + 8;

  sample_t [BeatElems-1:0] pred;

  always_comb begin
    logic [WideW-1:0] dc_sum;
    sample_t dc;
    logic [WideW-1:0] three_dc;
    dc_sum = WideW'(4);
    for (int k = 0; k < 4; k++) dc_sum = dc_sum + WideW'(refs_q[4+k]) + WideW'(refs_q[9+k]);
    dc = SampleW'(dc_sum >> 3);
    three_dc = WideW'(dc) + WideW'({dc, 1'b0});
    for (int e = 0; e < BeatElems; e++) begin
      int x;
      int y;
      logic [WideW-1:0] sum;
      logic signed [WideW-1:0] edge_value;
      logic signed [SampleW+1:0] delta;
      sample_t near;
      logic signed [SampleW:0] step;
      logic signed [SampleW+6:0] scaled;
      logic signed [WideW:0] blend;
      sample_t left;
      sample_t above;
      x = e % 4;
      y = e / 4;
      sum = '0;
      delta = '0;
      near = '0;
      step = '0;
      scaled = '0;
      blend = '0;
      edge_value = '0;
      left = refs_q[7-y];
      above = refs_q[9+x];
      pred[e] = dc;
      case (setup_q.kind)
        KindPlanar: begin
          sum = WideW'(3 - x) * WideW'(left) + WideW'(x + 1) * WideW'(refs_q[13])
              + WideW'(3 - y) * WideW'(above) + WideW'(y + 1) * WideW'(refs_q[3]) + WideW'(4);
          pred[e] = SampleW'(sum >> 3);
        end
        KindDc: begin
          if (setup_q.dc_filter && x == 0 && y == 0) begin
            pred[e] = SampleW'((WideW'(left) + WideW'({dc, 1'b0}) + WideW'(above) + WideW'(2)) >> 2);
          end else if (setup_q.dc_filter && y == 0) begin
            pred[e] = SampleW'((WideW'(above) + three_dc + WideW'(2)) >> 2);
          end else if (setup_q.dc_filter && x == 0) begin
            pred[e] = SampleW'((WideW'(left) + three_dc + WideW'(2)) >> 2);
          end
        end
        default: begin
          // One product per sample: (32 - f) * near + f * far = 32 * near + f * (far - near)
          near = refs_q[near_q[e]];
          step = signed'({1'b0, refs_q[far_q[e]]}) - signed'({1'b0, near});
          scaled = signed'({1'b0, frac_q[e]}) * step;
          blend = signed'((WideW + 1)'({near, 5'b00000})) + (WideW + 1)'(scaled) + 19'sd16;
          pred[e] = SampleW'(blend >>> 5);
          if (setup_q.ver_filter && x == 0) begin
            delta = signed'({2'b00, left}) - signed'({2'b00, refs_q[8]});
            edge_value = signed'(WideW'(refs_q[9])) + WideW'(delta >>> 1);
            pred[e] = clip_sample(20'(edge_value), setup_q.bit_depth_10);
          end
          if (setup_q.hor_filter && y == 0) begin
            delta = signed'({2'b00, above}) - signed'({2'b00, refs_q[8]});
            edge_value = signed'(WideW'(refs_q[7])) + WideW'(delta >>> 1);
            pred[e] = clip_sample(20'(edge_value), setup_q.bit_depth_10);
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_out <= '0;
    end else begin
      beat_out <= '{
          valid: setup_q.valid,
          first: 1'b1,
          last: 1'b1,
          index: '0,
          log2_size: 3'd2,
          bit_depth_10: setup_q.bit_depth_10,
          dst: setup_q.luma,
          ctx: setup_q.ctx
      };
    end
    pred_out <= pred;
    orig_out <= orig_q;
  end

endmodule
