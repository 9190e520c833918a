// Residual test: powers of the squared residual norm, rounded up, against tau^2.
module kt_sme_step_test
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic                  in_buffer,
    input  logic [     NormW-1:0] in_norm,    // r, 2^32 when saturated
    input  logic [  KtTermsW-1:0] in_terms,   // K
    input  logic [          15:0] in_tau,
    output logic                  out_valid,
    output logic                  out_buffer,
    output logic                  out_pass,
    output logic [KtStepErrW-1:0] out_error   // b2
);

  localparam int Powers = 3;  // v_2 to v_4
  localparam int StagesPerPower = 3;
  localparam int Stages = Powers * StagesPerPower;
  localparam int HalfW = 16;
  localparam int VW = 32;

  typedef struct packed {
    logic                buffer;
    logic                saturated;
    logic [KtTermsW-1:0] terms;
    logic [VW-1:0]       tau2;
    logic [VW-1:0]       norm;
    logic [Powers:0][VW-1:0] power;  // v_1 to v_4
  } carry_t;

  // STAGE 0 CAPTURE
  logic valid[Stages+1];
  carry_t carry[Stages+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s <= Stages; s++) begin
        valid[s] <= 1'b0;
      end
    end else begin
      valid[0] <= in_valid;
      for (int s = 1; s <= Stages; s++) begin
        valid[s] <= valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    carry[0].buffer <= in_buffer;
    carry[0].saturated <= in_norm[VW];
    carry[0].terms <= in_terms;
    carry[0].tau2 <= VW'(in_tau) * VW'(in_tau);
    carry[0].norm <= in_norm[VW-1:0];
    carry[0].power <= '0;
    carry[0].power[0] <= in_norm[VW-1:0];
  end

  // POWERS
  // v_(p+1) = ceil(v_p r / 2^32) in three stages: 16-bit partial products,
  // their sum, and the rounding up. Each partial product takes its operand
  // halves from registers of its own, loaded beside carry[First], so that
  // no operand bit drives two multipliers.
  logic [VW-1:0] partial[Powers][4];
  logic [2*VW-1:0] product[Powers];
  logic [VW-1:0] rounded_up[Powers];  // v_(p+2) ahead of its register

  for (genvar p = 0; p < Powers; p++) begin : g_power
    localparam int First = p * StagesPerPower;
    logic [VW-1:0] factor_next;
    logic [VW-1:0] norm_next;
    (* keep *) logic [HalfW-1:0] factor_half[4];
    (* keep *) logic [HalfW-1:0] norm_half[4];

    if (p == 0) begin : g_from_input
      assign factor_next = in_norm[VW-1:0];
      assign norm_next = in_norm[VW-1:0];
    end else begin : g_from_power
      assign factor_next = rounded_up[p-1];
      assign norm_next = carry[First-1].norm;
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < 4; k++) begin
        factor_half[k] <= factor_next[(k/2)*HalfW+:HalfW];
        norm_half[k] <= norm_next[(k%2)*HalfW+:HalfW];
      end
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < 4; k++) begin
        partial[p][k] <= VW'(factor_half[k]) * VW'(norm_half[k]);
      end
      carry[First+1] <= carry[First];
    end

    always_ff @(posedge clk) begin
      product[p] <= {partial[p][3], partial[p][0]}
          + (((2 * VW)'(partial[p][1]) + (2 * VW)'(partial[p][2])) << HalfW);
      carry[First+2] <= carry[First+1];
    end

    assign rounded_up[p] = product[p][2*VW-1:VW] + VW'(product[p][VW-1:0] != '0);

    always_ff @(posedge clk) begin
      carry[First+3] <= carry[First+2];
      carry[First+3].power[p+1] <= rounded_up[p];
    end
  end

  // RESULT
  logic [VW-1:0] error;

  always_comb begin
    case (carry[Stages].terms)
      KtTermsW'(1): error = carry[Stages].power[1];
      KtTermsW'(2): error = carry[Stages].power[2];
      default: error = carry[Stages].power[3];
    endcase
  end

  assign out_valid = valid[Stages];
  assign out_buffer = carry[Stages].buffer;
  assign out_error = error;
  assign out_pass = !carry[Stages].saturated && error <= carry[Stages].tau2;

endmodule
