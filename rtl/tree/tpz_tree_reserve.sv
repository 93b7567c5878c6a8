// Reserve of a CU, registered: what the fallback walk charges for it, and for
// a CU with a hypothesis the sum of its children's. Four children cost the same
// fallback beats as their parent and a fixed extra chain d(e) at depth e, so a
// reserve is the 8x8 fallback per 8x8 CU inside, less d(e) for every CU of
// depth e that the fallback walk codes whole, with every CU inside it. The
// picture edge and the rough split choice are fixed for the CTU, so we keep
// these counts for every CU of depths 0 to 2 and the walk's position only
// selects among them.
module tpz_tree_reserve
  import tpz_pkg::*;
  import tpz_tree_pkg::*;
(
    input logic clk,

    input logic [          3:0] x4,
    input logic [          3:0] y4,
    input logic [          1:0] depth,
    input logic [          5:0] luma_cols4,
    input logic [          5:0] luma_rows4,
    input logic [   DepthW-1:0] depth_min,
    input logic [NarrowPus-1:0] narrowed_split,

    output nom_t chain,
    output nom_t beats,
    output nom_t kids_chain
);

  localparam int unsigned EightsW = 7;
  localparam int unsigned CountW = 5;

  // Extra chain of a CU coded by its four children rather than its fallback
  nom_t [2:0] split_extra;

  always_comb begin
    for (int e = 0; e < 3; e++) split_extra[e] = (FallbackChain[e+1] << 2) - FallbackChain[e];
  end

  nom_t leaf_chain;
  logic [3:0] cols8;
  logic [3:0] rows8;

  assign leaf_chain = depth_min == 3'd4 ? NxnFallbackChain : FallbackChain[3];
  assign cols8 = luma_cols4 >= 6'd16 ? 4'd8 : luma_cols4[4:1];
  assign rows8 = luma_rows4 >= 6'd16 ? 4'd8 : luma_rows4[4:1];

  // Counts of the CTU's CUs, fixed for the CTU: 8x8 CUs inside, and CUs of
  // depths 0 to 2 that the fallback walk codes whole
  logic [15:0][2:0] eights16;
  logic [15:0] whole16;
  logic [3:0][EightsW-1:0] eights32;
  logic [3:0][2:0] kids_whole32;
  logic [3:0][2:0] whole16_in32;
  logic [3:0] whole32;
  logic [EightsW-1:0] eights64;
  logic [CountW-1:0] whole16_in64;
  logic [2:0] whole32_in64;
  logic whole64;

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      logic [3:0] index;
      logic [3:0] left8;
      logic [3:0] top8;
      logic [1:0] across;
      logic [1:0] down;
      index = 4'(k);
      left8 = {1'b0, index[2], index[0], 1'b0};
      top8 = {1'b0, index[3], index[1], 1'b0};
      across = cols8 <= left8 ? 2'd0 : (cols8 == left8 + 4'd1 ? 2'd1 : 2'd2);
      down = rows8 <= top8 ? 2'd0 : (rows8 == top8 + 4'd1 ? 2'd1 : 2'd2);
      eights16[k] = 3'(across) * 3'(down);
      whole16[k] = eights16[k] == 3'd4 && depth_min <= 3'd2 && !narrowed_split[5+k];
    end
    eights64 = '0;
    whole16_in64 = '0;
    whole32_in64 = '0;
    for (int j = 0; j < 4; j++) begin
      logic in_picture;
      in_picture = luma_cols4 >= (j[0] ? 6'd16 : 6'd8) && luma_rows4 >= (j[1] ? 6'd16 : 6'd8);
      whole32[j] = in_picture && depth_min <= 3'd1 && !narrowed_split[1+j];
      eights32[j] = EightsW'(eights16[4*j]) + EightsW'(eights16[4*j+1])
          + EightsW'(eights16[4*j+2]) + EightsW'(eights16[4*j+3]);
      kids_whole32[j] = 3'(whole16[4*j]) + 3'(whole16[4*j+1]) + 3'(whole16[4*j+2])
          + 3'(whole16[4*j+3]);
      whole16_in32[j] = whole32[j] ? 3'd4 : kids_whole32[j];
      eights64 = eights64 + eights32[j];
      whole16_in64 = whole16_in64 + CountW'(whole16_in32[j]);
      whole32_in64 = whole32_in64 + 3'(whole32[j]);
    end
    whole64 = luma_cols4 >= 6'd16 && luma_rows4 >= 6'd16 && depth_min == 3'd0 && !narrowed_split[0];
  end

  // The CU asked for. Its reserve counts d(e) off the 8x8 chains for every CU
  // of depth e coded whole in it, so a CU coded whole charges its fallback.
  logic [1:0] quarter;
  logic [3:0] sixteenth;
  logic inside8;
  logic [EightsW-1:0] eights;
  logic [2:0][CountW-1:0] whole;
  nom_t kids;

  assign quarter   = {y4[3], x4[3]};
  assign sixteenth = {y4[3], x4[3], y4[2], x4[2]};
  assign inside8   = {2'b00, x4} < luma_cols4 && {2'b00, y4} < luma_rows4;

  always_comb begin
    whole = '0;
    case (depth)
      2'd0: begin
        eights = eights64;
        whole[0] = CountW'(whole64);
        whole[1] = whole64 ? CountW'(4) : CountW'(whole32_in64);
        whole[2] = whole64 ? CountW'(16) : whole16_in64;
        kids = (FallbackChain[1] << 2) + NomW'(3'd4 - whole32_in64) * split_extra[1]
            + NomW'(CountW'(16) - whole16_in64) * split_extra[2];
      end
      2'd1: begin
        eights = eights32[quarter];
        whole[1] = CountW'(whole32[quarter]);
        whole[2] = CountW'(whole16_in32[quarter]);
        kids = (FallbackChain[2] << 2) + NomW'(3'd4 - kids_whole32[quarter]) * split_extra[2];
      end
      2'd2: begin
        eights = EightsW'(eights16[sixteenth]);
        whole[2] = CountW'(whole16[sixteenth]);
        kids = leaf_chain << 2;
      end
      default: begin
        eights = EightsW'(inside8);
        kids   = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    chain <= NomW'(eights) * leaf_chain - NomW'(whole[0]) * split_extra[0]
        - NomW'(whole[1]) * split_extra[1] - NomW'(whole[2]) * split_extra[2];
    beats <= NomW'(eights) * FallbackBeats[3];
    kids_chain <= kids;
  end

endmodule
