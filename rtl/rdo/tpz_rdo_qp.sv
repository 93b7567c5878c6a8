// Quantizer and dequantizer settings of a job from QpY, the chroma mapping and the
// bit depth. A job enters in the cycle it is taken and its settings leave four
// cycles later with its context, to be kept by context until its levels arrive.
module tpz_rdo_qp
  import tpz_pkg::*;
  import tpz_rdo_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               valid_in,
    input  ctx_t               ctx_in,
    input  comp_e              comp_in,
    input  qp_t                qp_in,
    input  logic               bit_depth_10_in,
    input  logic signed  [4:0] cb_offset_in,
    input  logic signed  [4:0] cr_offset_in,
    input  logic         [2:0] log2_size_in,
    output logic               valid_out,
    output ctx_t               ctx_out,
    output quant_par_t         quant_out,
    output dequant_par_t       dequant_out
);

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic chroma;
    logic bit_depth_10;
    logic [2:0] log2_size;
  } par_stage_t;

  par_stage_t par_stage_q[4];
  logic signed [6:0] qp_sum_q;
  logic signed [6:0] qpi_q;
  logic [5:0] qp_prime_q;
  logic [5:0] qp_prime_d_q;
  logic [3:0] per_q;

  // Job tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 4; stage++) par_stage_q[stage].valid <= 1'b0;
    end else begin
      par_stage_q[0].valid <= valid_in;
      for (int stage = 1; stage < 4; stage++) begin
        par_stage_q[stage].valid <= par_stage_q[stage-1].valid;
      end
    end
    par_stage_q[0].ctx <= ctx_in;
    par_stage_q[0].chroma <= comp_in != CompY;
    par_stage_q[0].bit_depth_10 <= bit_depth_10_in;
    par_stage_q[0].log2_size <= log2_size_in;
    for (int stage = 1; stage < 4; stage++) begin
      par_stage_q[stage].ctx <= par_stage_q[stage-1].ctx;
      par_stage_q[stage].chroma <= par_stage_q[stage-1].chroma;
      par_stage_q[stage].bit_depth_10 <= par_stage_q[stage-1].bit_depth_10;
      par_stage_q[stage].log2_size <= par_stage_q[stage-1].log2_size;
    end
  end

  // Qp' and its split into Qp'/6 and Qp'%6
  logic signed [6:0] chroma_offset;
  logic signed [6:0] qpi_low;
  logic signed [6:0] qp_mapped;

  always_comb begin
    case (comp_in)
      CompY:   chroma_offset = 7'sd0;
      CompCb:  chroma_offset = 7'(cb_offset_in);
      default: chroma_offset = 7'(cr_offset_in);
    endcase
    qpi_low   = par_stage_q[0].bit_depth_10 ? -7'sd12 : 7'sd0;
    qp_mapped = par_stage_q[1].chroma ? chroma_qp(qpi_q) : qpi_q;
  end

  always_ff @(posedge clk) begin
    qp_sum_q <= signed'({1'b0, qp_in}) + chroma_offset;

    if (qp_sum_q < qpi_low) qpi_q <= qpi_low;
    else if (qp_sum_q > 7'sd57) qpi_q <= 7'sd57;
    else qpi_q <= qp_sum_q;

    qp_prime_q <= 6'(qp_mapped + (par_stage_q[1].bit_depth_10 ? 7'sd12 : 7'sd0));

    per_q <= qp_per(qp_prime_q);
    qp_prime_d_q <= qp_prime_q;
  end

  // Scales and shifts
  logic [2:0] rem;
  logic [4:0] qbits_base;
  logic [3:0] bdshift;

  always_comb begin
    rem = qp_rem(qp_prime_d_q, per_q);
    qbits_base = par_stage_q[3].bit_depth_10 ? 5'd19 : 5'd21;
    bdshift = 4'(par_stage_q[3].log2_size) + (par_stage_q[3].bit_depth_10 ? 4'd5 : 4'd3);
  end

  assign valid_out = par_stage_q[3].valid;
  assign ctx_out = par_stage_q[3].ctx;
  assign quant_out = '{
          scale: quant_scale(rem),
          qbits: qbits_base - 5'(par_stage_q[3].log2_size) + 5'(per_q)
      };
  assign dequant_out = '{
          scale: {dequant_scale(rem), 4'b0},
          left: per_q >= bdshift,
          amount: (per_q >= bdshift) ? per_q - bdshift : bdshift - per_q
      };

endmodule
