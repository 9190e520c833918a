// Weighted squared Frobenius norm of R', rounded up term by term.
module kt_sme_step_norm
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    localparam int Lanes   = StepLanes,
    localparam int WeightW = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic        [      Lanes-1:0]          in_ok,
    input  logic signed [      Lanes-1:0][WeightW-1:0] in_weight,  // h = 2 (e_j - e_i) - 2
    input  kt_cm18_t                               in_value [Lanes],  // R'_ij
    input  logic                                   in_buffer,
    input  logic                                   in_first,
    input  logic                                   in_last,
    output logic                                   out_valid,
    output logic                                   out_buffer,
    output logic        [      NormW-1:0]          out_norm         // r, 2^32 when saturated
);

  localparam int SquareW = 2 * KtMantW;
  localparam int TermW = 72;  // a term before its saturation
  localparam logic [NormW-1:0] NormMax = NormW'(1) << 32;

  typedef struct packed {
    logic [Lanes-1:0]                    ok;
    logic signed [Lanes-1:0][WeightW-1:0] weight;
    logic                                buffer;
    logic                                first;
    logic                                last;
  } carry_t;

  // STAGE 1 SQUARES
  logic valid1;
  carry_t carry1;
  logic [SquareW-1:0] square1_i[Lanes];
  logic [SquareW-1:0] square1_q[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    carry1 <= '{in_ok, in_weight, in_buffer, in_first, in_last};
    for (int l = 0; l < Lanes; l++) begin
      square1_i[l] <= SquareW'(in_value[l].i * in_value[l].i);
      square1_q[l] <= SquareW'(in_value[l].q * in_value[l].q);
    end
  end

  // STAGE 2 SUM OF SQUARES
  logic valid2;
  carry_t carry2;
  logic [SquareW:0] square2[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    carry2 <= carry1;
    for (int l = 0; l < Lanes; l++) begin
      square2[l] <= (SquareW + 1)'(square1_i[l]) + (SquareW + 1)'(square1_q[l]);
    end
  end

  // STAGES 3 AND 4 WEIGHTED TERMS
  // t = min(s 2^h, 2^32) for h >= 0 and ceil(s / 2^-h) below, so every
  // non-zero entry adds at least one LSB. The shift and the rounding up take
  // one stage each.
  typedef struct packed {
    logic [NormW-1:0] floor_value;
    logic             sticky;  // bits shifted out, so add one
  } shifted_t;

  function automatic shifted_t shift_term(logic [SquareW:0] value,
                                          logic signed [WeightW-1:0] weight);
    shifted_t result;
    logic [TermW-1:0] wide;
    int amount;
    amount = int'(weight);
    result.sticky = 1'b0;
    if (amount >= 0) begin
      wide = TermW'(value) << ((amount > 33) ? 33 : amount);
      result.floor_value = (wide > TermW'(NormMax)) ? NormMax : NormW'(wide);
      return result;
    end
    amount = -amount;
    if (amount > SquareW) begin
      result.floor_value = '0;
      result.sticky = value != '0;
      return result;
    end
    wide = TermW'(value) >> amount;
    result.floor_value = NormW'(wide);
    result.sticky = (TermW'(value) & ((TermW'(1) << amount) - 1'b1)) != '0;
    return result;
  endfunction

  logic valid3;
  carry_t carry3;
  shifted_t shifted3[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    carry3 <= carry2;
    for (int l = 0; l < Lanes; l++) begin
      shifted3[l] <= carry2.ok[l] ? shift_term(square2[l], carry2.weight[l]) : '0;
    end
  end

  logic valid3b;
  carry_t carry3b;
  logic [NormW-1:0] weighted3[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3b <= 1'b0;
    end else begin
      valid3b <= valid3;
    end
  end

  always_ff @(posedge clk) begin
    carry3b <= carry3;
    for (int l = 0; l < Lanes; l++) begin
      weighted3[l] <= shifted3[l].floor_value + NormW'(shifted3[l].sticky);
    end
  end

  // STAGE 5 GROUP SUM
  logic valid4;
  carry_t carry4;
  logic [NormW+2:0] group4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid4 <= 1'b0;
    end else begin
      valid4 <= valid3b;
    end
  end

  // Terms are at most 2^32, so eight of them fit NormW + 3 bits.
  function automatic logic [NormW+2:0] group_sum(logic [NormW-1:0] terms[Lanes]);
    logic [NormW+2:0] total;
    total = '0;
    for (int l = 0; l < Lanes; l++) begin
      total = total + (NormW + 3)'(terms[l]);
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    carry4 <= carry3b;
    group4 <= group_sum(weighted3);
  end

  // STAGE 6 NORM
  logic [NormW+2:0] sum;
  logic [NormW-1:0] norm;

  assign sum = (NormW + 3)'(carry4.first ? '0 : norm) + (NormW + 3)'(group4);

  always_ff @(posedge clk) begin
    if (valid4) begin
      norm <= (sum > (NormW + 3)'(NormMax)) ? NormMax : NormW'(sum);
    end
    out_buffer <= carry4.buffer;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid4 && carry4.last;
    end
  end

  assign out_norm = norm;

  logic unused_carry;
  assign unused_carry = ^{carry4.ok, carry4.weight};

endmodule
