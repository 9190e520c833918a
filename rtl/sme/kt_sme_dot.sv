// One lane of the shared product array: an exact 16-term complex dot product, or two of 8 terms.
module kt_sme_dot
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                   clk,
    input  kt_row_t                a,
    input  kt_row_t                b,
    input  logic                   split,   // terms 7:0 and 15:8 summed apart
    output logic signed [DotW-1:0] sum_i,   // every term, or terms 7:0 when split
    output logic signed [DotW-1:0] sum_q,
    output logic signed [DotW-1:0] high_i,  // terms 15:8
    output logic signed [DotW-1:0] high_q
);

  localparam int Terms = KtMaxLayers;
  localparam int LowW = 9;  // unsigned low part of b
  localparam int HighW = KtMantW - LowW;  // signed high part of b
  localparam int PartW = KtMantW + LowW + 1;
  localparam int TermW = 2 * KtMantW + 2;  // one complex product
  localparam int QuadW = TermW + 2;

  // STAGE 0 OPERANDS
  // a is registered four times, so that each bit of a drives one product,
  // and neither the operand select nor a RAM read reaches a multiplier.
  (* keep *) kt_row_t a0[4];
  kt_row_t b0;
  logic split0;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      a0[c] <= a;
    end
    b0 <= b;
    split0 <= split;
  end

  // STAGE 1 PARTIAL PRODUCTS
  // Each 18 x 18 product is split at bit 9 of b into two 18 x 9 products,
  // which keeps the multiplier stage short.
  logic signed [PartW-1:0] ii_low1[Terms];
  logic signed [PartW-1:0] ii_high1[Terms];
  logic signed [PartW-1:0] qq_low1[Terms];
  logic signed [PartW-1:0] qq_high1[Terms];
  logic signed [PartW-1:0] iq_low1[Terms];
  logic signed [PartW-1:0] iq_high1[Terms];
  logic signed [PartW-1:0] qi_low1[Terms];
  logic signed [PartW-1:0] qi_high1[Terms];
  logic split1;

  for (genvar k = 0; k < Terms; k++) begin : g_term
    logic signed [LowW:0] b_i_low;
    logic signed [LowW:0] b_q_low;
    logic signed [HighW-1:0] b_i_high;
    logic signed [HighW-1:0] b_q_high;

    assign b_i_low  = {1'b0, b0[k].i[LowW-1:0]};
    assign b_q_low  = {1'b0, b0[k].q[LowW-1:0]};
    assign b_i_high = b0[k].i[KtMantW-1:LowW];
    assign b_q_high = b0[k].q[KtMantW-1:LowW];

    always_ff @(posedge clk) begin
      ii_low1[k]  <= PartW'(a0[0][k].i) * PartW'(b_i_low);
      qi_low1[k]  <= PartW'(a0[0][k].q) * PartW'(b_i_low);
      ii_high1[k] <= PartW'(a0[1][k].i) * PartW'(b_i_high);
      qi_high1[k] <= PartW'(a0[1][k].q) * PartW'(b_i_high);
      qq_low1[k]  <= PartW'(a0[2][k].q) * PartW'(b_q_low);
      iq_low1[k]  <= PartW'(a0[2][k].i) * PartW'(b_q_low);
      qq_high1[k] <= PartW'(a0[3][k].q) * PartW'(b_q_high);
      iq_high1[k] <= PartW'(a0[3][k].i) * PartW'(b_q_high);
    end
  end

  always_ff @(posedge clk) begin
    split1 <= split0;
  end

  // STAGE 2 COMPLEX PRODUCTS
  logic signed [TermW-1:0] term_i2[Terms];
  logic signed [TermW-1:0] term_q2[Terms];
  logic split2;

  for (genvar k = 0; k < Terms; k++) begin : g_complex
    always_ff @(posedge clk) begin
      term_i2[k] <= ((TermW'(ii_high1[k]) <<< LowW) + TermW'(ii_low1[k]))
          - ((TermW'(qq_high1[k]) <<< LowW) + TermW'(qq_low1[k]));
      term_q2[k] <= ((TermW'(iq_high1[k]) <<< LowW) + TermW'(iq_low1[k]))
          + ((TermW'(qi_high1[k]) <<< LowW) + TermW'(qi_low1[k]));
    end
  end

  always_ff @(posedge clk) begin
    split2 <= split1;
  end

  // STAGE 3 SUMS OF FOUR
  logic signed [QuadW-1:0] quad_i3[Terms/4];
  logic signed [QuadW-1:0] quad_q3[Terms/4];
  logic split3;

  for (genvar h = 0; h < Terms / 4; h++) begin : g_quad
    always_ff @(posedge clk) begin
      quad_i3[h] <= (QuadW'(term_i2[4*h]) + QuadW'(term_i2[4*h+1]))
          + (QuadW'(term_i2[4*h+2]) + QuadW'(term_i2[4*h+3]));
      quad_q3[h] <= (QuadW'(term_q2[4*h]) + QuadW'(term_q2[4*h+1]))
          + (QuadW'(term_q2[4*h+2]) + QuadW'(term_q2[4*h+3]));
    end
  end

  always_ff @(posedge clk) begin
    split3 <= split2;
  end

  // STAGE 4 SUMS
  always_ff @(posedge clk) begin
    if (split3) begin
      sum_i <= DotW'(quad_i3[0]) + DotW'(quad_i3[1]);
      sum_q <= DotW'(quad_q3[0]) + DotW'(quad_q3[1]);
    end else begin
      sum_i <= DotW'((QuadW + 2)'(quad_i3[0]) + (QuadW + 2)'(quad_i3[1]))
          + DotW'((QuadW + 2)'(quad_i3[2]) + (QuadW + 2)'(quad_i3[3]));
      sum_q <= DotW'((QuadW + 2)'(quad_q3[0]) + (QuadW + 2)'(quad_q3[1]))
          + DotW'((QuadW + 2)'(quad_q3[2]) + (QuadW + 2)'(quad_q3[3]));
    end
    high_i <= DotW'(quad_i3[2]) + DotW'(quad_i3[3]);
    high_q <= DotW'(quad_q3[2]) + DotW'(quad_q3[3]);
  end

endmodule
