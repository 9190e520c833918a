// Per-layer gain, SINR, LLR scale and symbol shift, one layer per cycle.
module kt_sme_gain
  import kt_pkg::*;
#(
    localparam int XShiftW = 7
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_sel,
    input  logic        [   KtLayerW-1:0] in_layer,
    input  logic signed [    KtMantW-1:0] in_diag,        // real part of X_ii
    input  logic        [   KtNoiseW-1:0] in_noise,       // n'_i
    input  logic signed [   KtShiftW-1:0] in_noise_exp,   // ne_i
    input  logic                          in_loaded,
    input  logic                          in_failed,
    input  logic        [ KtStepErrW-1:0] in_step_err,    // b2
    input  logic signed [   KtShiftW-1:0] in_inv_exp,     // xe
    input  logic        [KtLayerExpW-1:0] in_layer_exp,   // e_i
    input  logic        [  KtBfpExpW-1:0] in_exp_h,
    input  logic        [  KtBfpExpW-1:0] in_exp_y,
    input  logic signed [   KtShiftW-1:0] in_mf_exp,      // F
    input  kt_mod_e                       in_modulation,
    input  logic        [           15:0] in_llr_scale,
    output logic                          early_valid,    // rho and x_shift, a cycle ahead
    output logic                          early_sel,
    output logic        [   KtLayerW-1:0] early_layer,
    output logic        [     KtRhoW-1:0] early_rho,
    output logic signed [    XShiftW-1:0] early_x_shift,
    output logic                          out_valid,
    output logic                          out_sel,
    output logic        [   KtLayerW-1:0] out_layer,
    output logic        [      KtMuW-1:0] out_mu,
    output logic        [   KtScaleW-1:0] out_scale,
    output logic signed [   KtShiftW-1:0] out_shift
);

  localparam int NoiseTermW = KtNoiseW + 1;  // t_i, saturating
  localparam int NoiseRoundW = NoiseTermW + 1;
  localparam int RawProductW = NoiseTermW + KtMantW - 1;  // t_i X_ii
  localparam int ProductW = 51;  // p_i with the step error added
  localparam int TermW = ProductW + 1;  // each term before its rounding
  localparam int StepExpMin = -50;  // lowest fh
  localparam int WeightW = 33;  // W_m s
  localparam int WeightLowW = 17;
  localparam int RecipW = 18;
  localparam int ScaleProdW = RecipW + WeightW;  // C
  localparam int GainExpW = 10;  // ge
  localparam int ExpSumW = GainExpW;
  localparam int EmptyGainExp = 32;  // ge when no noise is left
  localparam int SumW = 11;
  localparam int XShiftMin = -16;  // saturates any non-zero sum
  localparam int XShiftMax = 42;  // rounds any sum to zero
  localparam int RecipLatency = KtRecipLatency;
  localparam int ProductLzW = $clog2(ProductW + 1);
  localparam int ScaleLzW = $clog2(ScaleProdW + 1);

  // round(2^18 / K^2) per modulation
  localparam logic [17:0] Weight[4] = '{18'd131072, 18'd26214, 18'd6242, 18'd1542};

  // Shifts left by amount or right by -amount. Each count is clamped where
  // the result already saturates or vanishes.
  localparam int ShiftW = 72;

  function automatic logic [ShiftW-1:0] shift_clamped(logic [ShiftW-1:0] value, int amount,
                                                      int left_max, int right_max);
    if (amount >= 0) begin
      return value << ((amount > left_max) ? left_max : amount);
    end
    return value >> ((-amount > right_max) ? right_max : -amount);
  endfunction

  // STAGE 0 OPERANDS
  // The noise term is n'_i with exponent ne_i, or on a loaded subcarrier
  // rnd(n'_i, -(ne_i + 17)) + D in Q.17. The shift goes one place further
  // left, so that adding one and halving rounds half up. The term saturates
  // at 18 bits, which n'_i 2^ne_i < 1 never reaches. With a step error the
  // product and b2 are both rounded to fh = max(te + xe, -50), and again
  // each shift goes one place short of the rounding shift.
  localparam int NoiseWideW = NoiseRoundW + KtNoiseW;
  localparam int NoiseRoundMax = (1 << NoiseRoundW) - 1;
  localparam int NoiseTermMax = (1 << NoiseTermW) - 1;

  logic v0;
  logic sel0;
  logic [KtLayerW-1:0] layer0;
  logic [KtMantW-2:0] diag0;
  logic [NoiseTermW-1:0] noise0;
  logic failed0;
  logic signed [XShiftW-1:0] x_shift0;
  kt_mod_e modulation0;
  logic [15:0] llr_scale0;
  logic [KtStepErrW-1:0] step_err0;
  logic signed [ExpSumW-1:0] exp0;  // fh
  logic signed [ExpSumW-1:0] raw_amount0;
  logic signed [ExpSumW-1:0] err_amount0;
  logic signed [ExpSumW-1:0] exp_raw;  // te + xe
  logic signed [ExpSumW-1:0] exp_step;
  logic signed [SumW-1:0] x_shift_sum;
  logic signed [KtShiftW:0] noise_amount;
  logic [NoiseWideW-1:0] noise_wide;
  logic [NoiseRoundW-1:0] noise_shifted;
  logic [NoiseRoundW:0] noise_loaded;

  // e_i + ey - eH - xe - F - 12
  assign x_shift_sum = SumW'(in_layer_exp) + SumW'(in_exp_y) - SumW'(in_exp_h) - SumW'(in_inv_exp)
      - SumW'(in_mf_exp) - SumW'(12);

  assign noise_amount = (KtShiftW + 1)'(in_noise_exp) + (KtShiftW + 1)'(18);
  assign noise_wide = NoiseWideW'(shift_clamped(
      ShiftW'(in_noise), int'(noise_amount), NoiseRoundW, KtNoiseW
  ));
  assign noise_shifted = (noise_wide > NoiseWideW'(NoiseRoundMax)) ? '1 : NoiseRoundW'(noise_wide);
  // (r + 1) / 2 + D as (r + 1 + 2 D) / 2
  assign noise_loaded = (({1'b0, noise_shifted} + (NoiseRoundW + 1)'(1 + 2 * KtLoading)) >> 1);

  assign exp_raw = (in_loaded ? -ExpSumW'(17) : ExpSumW'(in_noise_exp)) + ExpSumW'(in_inv_exp);
  assign exp_step = (in_step_err != '0 && exp_raw < ExpSumW'(StepExpMin)) ? ExpSumW'(StepExpMin)
                                                                         : exp_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v0 <= 1'b0;
    end else begin
      v0 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    sel0   <= in_sel;
    layer0 <= in_layer;
    diag0  <= in_diag[KtMantW-1] ? '0 : in_diag[KtMantW-2:0];
    if (!in_loaded) begin
      noise0 <= NoiseTermW'(in_noise);
    end else begin
      noise0 <= (noise_loaded > (NoiseRoundW + 1)'(NoiseTermMax)) ? '1 : NoiseTermW'(noise_loaded);
    end
    failed0 <= in_failed;
    if (x_shift_sum < SumW'(XShiftMin)) begin
      x_shift0 <= XShiftW'(XShiftMin);
    end else if (x_shift_sum > SumW'(XShiftMax)) begin
      x_shift0 <= XShiftW'(XShiftMax);
    end else begin
      x_shift0 <= XShiftW'(x_shift_sum);
    end
    modulation0 <= in_modulation;
    llr_scale0  <= in_llr_scale;
    step_err0   <= in_step_err;
    exp0        <= exp_step;
    raw_amount0 <= exp_raw - exp_step + ExpSumW'(1);
    err_amount0 <= -exp_step - ExpSumW'(31);
  end

  // STAGE 1 PRODUCTS AND ERROR TERMS
  // nu16 = min(rnd(p, -(fh + 16)), 2^16) shifts p left by fh + 17 before the
  // rounding, and ge = -17 - q - fh with q = 51 - zeros(p).
  localparam int ErrLeftMax = 1 - StepExpMin - 32;

  logic v1;
  logic sel1;
  logic [KtLayerW-1:0] layer1;
  logic [TermW-1:0] raw_term1;
  logic [TermW-1:0] err_term1;
  logic [WeightW-1:0] weight1;
  logic signed [ExpSumW-1:0] nu_amount1;
  logic signed [ExpSumW-1:0] gain_base1;
  logic failed1;
  logic signed [XShiftW-1:0] x_shift1;
  logic [RawProductW-1:0] raw_product;

  assign raw_product = RawProductW'(noise0) * RawProductW'(diag0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v1 <= 1'b0;
    end else begin
      v1 <= v0;
    end
  end

  always_ff @(posedge clk) begin
    sel1 <= sel0;
    layer1 <= layer0;
    raw_term1 <= TermW'(shift_clamped(ShiftW'(raw_product), int'(raw_amount0), 1, RawProductW));
    err_term1 <= TermW'(shift_clamped(
        ShiftW'(step_err0), int'(err_amount0), ErrLeftMax, KtStepErrW
    ));
    weight1 <= WeightW'(Weight[modulation0]) * WeightW'(llr_scale0);
    nu_amount1 <= exp0 + ExpSumW'(17);
    gain_base1 <= -ExpSumW'(17 + ProductW) - exp0;
    failed1 <= failed0;
    x_shift1 <= x_shift0;
  end

  // STAGE 2 PRODUCT WITH STEP ERROR
  // Both terms are rounded half up, so each adds its own lowest bit.
  logic v1b;
  logic sel1b;
  logic [KtLayerW-1:0] layer1b;
  logic [ProductW-1:0] p1b;
  logic [WeightW-1:0] weight1b;
  logic signed [ExpSumW-1:0] nu_amount1b;
  logic signed [ExpSumW-1:0] gain_base1b;
  logic failed1b;
  logic signed [XShiftW-1:0] x_shift1b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v1b <= 1'b0;
    end else begin
      v1b <= v1;
    end
  end

  always_ff @(posedge clk) begin
    sel1b <= sel1;
    layer1b <= layer1;
    p1b <= ProductW'(raw_term1 >> 1) + ProductW'(err_term1 >> 1) + ProductW'(raw_term1[0])
        + ProductW'(err_term1[0]);
    weight1b <= weight1;
    nu_amount1b <= nu_amount1;
    gain_base1b <= gain_base1;
    failed1b <= failed1;
    x_shift1b <= x_shift1;
  end

  // STAGE 3 NORMALIZATION COUNT AND NOISE FRACTION
  // Anything at or above 2^17 before the rounding ends at the clamp.
  localparam int NuRoundW = KtMuW + 1;

  logic v2;
  logic sel2;
  logic [KtLayerW-1:0] layer2;
  logic [ProductW-1:0] p2;
  logic [ProductLzW-1:0] p_zeros;
  logic [ProductLzW-1:0] p_zeros2;
  logic [NuRoundW-1:0] nu_shifted2;
  logic [WeightW-1:0] weight2;
  logic signed [ExpSumW-1:0] gain_base2;
  logic failed2;
  logic signed [XShiftW-1:0] x_shift2;
  logic [ProductW+NuRoundW-1:0] nu_wide;

  kt_lzc #(
      .WIDTH(ProductW)
  ) u_p_lzc (
      .in_data(p1b),
      .count  (p_zeros)
  );

  assign nu_wide = (ProductW + NuRoundW)'(shift_clamped(
      ShiftW'(p1b), int'(nu_amount1b), NuRoundW, ProductW
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v2 <= 1'b0;
    end else begin
      v2 <= v1b;
    end
  end

  always_ff @(posedge clk) begin
    sel2 <= sel1b;
    layer2 <= layer1b;
    p2 <= p1b;
    p_zeros2 <= p_zeros;
    nu_shifted2 <= (nu_wide > (ProductW + NuRoundW)'(1 << KtMuW)) ? NuRoundW'(1 << KtMuW)
                                                                : NuRoundW'(nu_wide);
    weight2 <= weight1b;
    gain_base2 <= gain_base1b;
    failed2 <= failed1b;
    x_shift2 <= x_shift1b;
  end

  // STAGE 4 RECIPROCAL OPERAND
  // A zero p_i skips the reciprocal. A failed subcarrier then gets g, ge and
  // mu16 of zero, any other one g = 2^17, ge = 32 and mu16 = 2^16.
  typedef struct packed {
    logic                       sel;
    logic [KtLayerW-1:0]        layer;
    logic [KtMuW-1:0]           mu;
    logic signed [GainExpW-1:0] gain_exp;
    logic [WeightW-1:0]         weight;
    logic signed [XShiftW-1:0]  x_shift;
    logic                       p_zero;
    logic                       failed;
  } carry_t;

  logic v3;
  logic [RecipW-1:0] normalized3;
  carry_t carry3;
  logic p_zero;
  logic [KtMuW-1:0] nu16;
  // the bits below the reciprocal operand are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] p_aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  assign p_zero = p_zeros2 == ProductLzW'(ProductW);
  assign nu16 = KtMuW'((nu_shifted2 + NuRoundW'(1)) >> 1);
  assign p_aligned = p2 << p_zeros2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v3 <= 1'b0;
    end else begin
      v3 <= v2;
    end
  end

  always_ff @(posedge clk) begin
    normalized3 <= p_aligned[ProductW-1-:RecipW];
    carry3.sel <= sel2;
    carry3.layer <= layer2;
    carry3.mu <= (p_zero && failed2) ? '0 : KtMuW'(1 << 16) - nu16;
    if (p_zero) begin
      carry3.gain_exp <= failed2 ? '0 : GainExpW'(EmptyGainExp);
    end else begin
      carry3.gain_exp <= GainExpW'(gain_base2) + GainExpW'(p_zeros2);
    end
    carry3.weight  <= weight2;
    carry3.x_shift <= x_shift2;
    carry3.p_zero  <= p_zero;
    carry3.failed  <= failed2;
  end

  // STAGES 5 TO 9 RECIPROCAL
  logic [RecipLatency-1:0] v_recip;
  logic recip_valid;
  logic [RecipW-1:0] recip;
  carry_t carry8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v_recip <= '0;
    end else begin
      v_recip <= {v_recip[RecipLatency-2:0], v3};
    end
  end

  kt_recip #(
      .TAG_WIDTH($bits(carry_t))
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (v3 && !carry3.p_zero),
      .in_tag   (carry3),
      .in_data  (normalized3),
      .out_valid(recip_valid),
      .out_tag  (carry8),
      .out_data (recip)
  );

  // STAGE 10 SCALE PRODUCTS AND SINR SHIFT
  // rho = usat(rnd(g, -ge - 4) - 16, 20), shifted by one less than the
  // rounding shift. The clamp at 22 bits keeps every saturating case
  // saturating.
  localparam int RhoRoundW = KtRhoW + 2;
  localparam int RhoLeftMax = RhoRoundW;
  localparam int RhoWideW = RecipW + RhoRoundW;

  logic v9;
  logic [RecipW-1:0] gain;
  logic [RecipW+WeightLowW-1:0] scale_low9;
  logic [RecipW+WeightW-WeightLowW-1:0] scale_high9;
  logic [RhoRoundW-1:0] rho_shifted9;
  logic signed [GainExpW-1:0] gain_exp9;
  logic sel9;
  logic [KtLayerW-1:0] layer9;
  logic [KtMuW-1:0] mu9;
  logic signed [XShiftW-1:0] x_shift9;
  logic signed [GainExpW:0] rho_amount;
  logic [RhoWideW-1:0] rho_wide;

  assign gain = !carry8.p_zero ? recip : carry8.failed ? '0 : RecipW'(1 << 17);
  assign rho_amount = -(GainExpW + 1)'(carry8.gain_exp) - (GainExpW + 1)'(5);

  assign rho_wide = RhoWideW'(shift_clamped(ShiftW'(gain), -int'(rho_amount), RhoLeftMax, RecipW));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v9 <= 1'b0;
    end else begin
      v9 <= v_recip[RecipLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    scale_low9 <= (RecipW + WeightLowW)'(gain)
        * (RecipW + WeightLowW)'(carry8.weight[WeightLowW-1:0]);
    scale_high9 <= (RecipW + WeightW - WeightLowW)'(gain)
        * (RecipW + WeightW - WeightLowW)'(carry8.weight[WeightW-1:WeightLowW]);
    rho_shifted9 <= (rho_wide > RhoWideW'((1 << RhoRoundW) - 1)) ? '1 : RhoRoundW'(rho_wide);
    gain_exp9 <= carry8.gain_exp;
    sel9 <= carry8.sel;
    layer9 <= carry8.layer;
    mu9 <= carry8.mu;
    x_shift9 <= carry8.x_shift;
  end

  // STAGE 11 SCALE SUM AND SINR
  logic v10;
  logic [ScaleProdW-1:0] scale10;
  logic [KtRhoW-1:0] rho10;
  logic signed [GainExpW-1:0] gain_exp10;
  logic sel10;
  logic [KtLayerW-1:0] layer10;
  logic [KtMuW-1:0] mu10;
  logic signed [XShiftW-1:0] x_shift10;
  logic [RhoRoundW-1:0] rho_rounded;

  assign rho_rounded = RhoRoundW'(({1'b0, rho_shifted9} + (RhoRoundW + 1)'(1)) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v10 <= 1'b0;
    end else begin
      v10 <= v9;
    end
  end

  always_ff @(posedge clk) begin
    scale10 <= (ScaleProdW'(scale_high9) << WeightLowW) + ScaleProdW'(scale_low9);
    if (rho_rounded < RhoRoundW'(16)) begin
      rho10 <= '0;
    end else if (rho_rounded - RhoRoundW'(16) > RhoRoundW'((1 << KtRhoW) - 1)) begin
      rho10 <= '1;
    end else begin
      rho10 <= KtRhoW'(rho_rounded - RhoRoundW'(16));
    end
    gain_exp10 <= gain_exp9;
    sel10 <= sel9;
    layer10 <= layer9;
    mu10 <= mu9;
    x_shift10 <= x_shift9;
  end

  assign early_valid = v10;
  assign early_sel = sel10;
  assign early_layer = layer10;
  assign early_rho = rho10;
  assign early_x_shift = x_shift10;

  // STAGE 12 SCALE NORMALIZATION COUNT
  logic v11;
  logic [ScaleProdW-1:0] scale11;
  logic [ScaleLzW-1:0] scale_zeros;
  logic [ScaleLzW-1:0] scale_zeros11;
  logic signed [GainExpW-1:0] gain_exp11;
  logic sel11;
  logic [KtLayerW-1:0] layer11;
  logic [KtMuW-1:0] mu11;

  kt_lzc #(
      .WIDTH(ScaleProdW)
  ) u_scale_lzc (
      .in_data(scale10),
      .count  (scale_zeros)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      v11 <= 1'b0;
    end else begin
      v11 <= v10;
    end
  end

  always_ff @(posedge clk) begin
    scale11 <= scale10;
    scale_zeros11 <= scale_zeros;
    gain_exp11 <= gain_exp10;
    sel11 <= sel10;
    layer11 <= layer10;
    mu11 <= mu10;
  end

  // OUTPUT MANTISSA AND SHIFT
  // cm keeps the top 16 bits of C, and csh = 54 - t - ge is clamped to the
  // field. The clamp changes no LLR, because a shift above 55 rounds every
  // product to zero and one below -7 saturates every non-zero product.
  localparam int ScaleBitsW = ScaleLzW + 1;

  // cm is the top of the aligned product, the rest is truncated by design
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ScaleProdW-1:0] scale_aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ScaleBitsW-1:0] truncated;
  logic signed [GainExpW+1:0] shift_sum;

  assign scale_aligned = scale11 << scale_zeros11;
  assign truncated = (scale_zeros11 < ScaleLzW'(ScaleProdW - KtScaleW))
      ? ScaleBitsW'(ScaleProdW - KtScaleW) - ScaleBitsW'(scale_zeros11) : '0;
  assign shift_sum = (GainExpW + 2)'(54) - (GainExpW + 2)'(truncated) - (GainExpW + 2)'(gain_exp11);

  assign out_valid = v11;
  assign out_sel = sel11;
  assign out_layer = layer11;
  assign out_mu = mu11;
  assign out_scale = (truncated != '0) ? scale_aligned[ScaleProdW-1-:KtScaleW]
                                       : scale11[KtScaleW-1:0];
  assign out_shift = (shift_sum > (GainExpW + 2)'(127)) ? 8'sd127
                   : (shift_sum < -(GainExpW + 2)'(128)) ? -8'sd128 : KtShiftW'(shift_sum);

  logic unused_recip_valid;
  assign unused_recip_valid = recip_valid;

endmodule
