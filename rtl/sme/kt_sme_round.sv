// Rounding of one equalized layer-RE from its exact dot product to the symbol scale.
module kt_sme_round
  import kt_pkg::*;
#(
    localparam int XShiftW = 7,
    localparam int SumW = 41
) (
    input  logic                      clk,
    input  logic signed [   SumW-1:0] sum_i,
    input  logic signed [   SumW-1:0] sum_q,
    input  logic signed [XShiftW-1:0] x_shift,  // rounding shift of the layer
    output kt_iq16_t                  x
);

  localparam int RoundW = KtXW + 2;  // before the final halving, saturating
  localparam int MaxLeft = RoundW - 1;
  localparam int WideW = SumW + MaxLeft;

  // STAGE 1 SHIFT
  // The sum moves by one less than the rounding shift, so that adding one
  // and halving rounds half up. The clamp keeps every saturating value
  // saturating.
  logic signed [ RoundW-1:0] round_i;
  logic signed [ RoundW-1:0] round_q;
  logic signed [XShiftW-1:0] amount;

  assign amount = x_shift - XShiftW'(1);

  function automatic logic signed [RoundW-1:0] align(logic signed [SumW-1:0] value,
                                                     logic signed [XShiftW-1:0] shift_by);
    logic signed [WideW-1:0] wide;
    if (shift_by < 0) begin
      wide = WideW'(value) <<< ((-shift_by > XShiftW'(MaxLeft)) ? MaxLeft : -int'(shift_by));
    end else begin
      wide = WideW'(value) >>> ((shift_by > XShiftW'(SumW)) ? SumW : int'(shift_by));
    end
    if (wide > WideW'(2 ** (RoundW - 1) - 1)) begin
      return RoundW'(2 ** (RoundW - 1) - 1);
    end else if (wide < -WideW'(2 ** (RoundW - 1))) begin
      return RoundW'(-(2 ** (RoundW - 1)));
    end
    return RoundW'(wide);
  endfunction

  always_ff @(posedge clk) begin
    round_i <= align(sum_i, amount);
    round_q <= align(sum_q, amount);
  end

  // STAGE 2 ROUNDING AND SATURATION
  function automatic logic signed [KtXW-1:0] finish(logic signed [RoundW-1:0] value);
    logic signed [RoundW:0] halved;
    halved = ((RoundW + 1)'(value) + (RoundW + 1)'(1)) >>> 1;
    if (halved > (RoundW + 1)'(2 ** (KtXW - 1) - 1)) begin
      return KtXW'(2 ** (KtXW - 1) - 1);
    end else if (halved < -(RoundW + 1)'(2 ** (KtXW - 1) - 1)) begin
      return KtXW'(-(2 ** (KtXW - 1) - 1));
    end
    return KtXW'(halved);
  endfunction

  always_ff @(posedge clk) begin
    x.i <= finish(round_i);
    x.q <= finish(round_q);
  end

endmodule
