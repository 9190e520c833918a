// One equalized layer-RE: a 16-term complex dot product, rounded to the symbol scale.
module kt_sme_lane
  import kt_pkg::*;
#(
    localparam int XShiftW = 7
) (
    input  logic                          clk,
    input  kt_cm18_t    [KtMaxLayers-1:0] row,      // X_ij over j
    input  kt_cm18_t    [KtMaxLayers-1:0] column,   // Y_jt over j
    input  logic signed [    XShiftW-1:0] x_shift,  // rounding shift of the layer
    output kt_iq16_t                      x
);

  localparam int Terms = KtMaxLayers;
  localparam int ProductW = 2 * KtMantW;
  localparam int PairW = ProductW + 2;  // one complex product plus one tree level
  localparam int QuadW = PairW + 2;
  localparam int SumW = QuadW + 1;
  localparam int RoundW = KtXW + 2;  // before the final halving, saturating
  localparam int MaxLeft = RoundW - 1;
  localparam int WideW = SumW + MaxLeft;

  // STAGE 0 OPERANDS
  // Each lane registers its own copies of the operands, so that neither the
  // RAM read nor the column shared by the lanes drives a multiplier, and
  // each operand bit drives one product. Copy 0 of the row meets column.i,
  // copy 0 of the column meets row.i.
  (* keep *) kt_cm18_t [1:0][Terms-1:0] row0;
  (* keep *) kt_cm18_t [1:0][Terms-1:0] column0;
  logic signed [XShiftW-1:0] shift0;

  always_ff @(posedge clk) begin
    row0 <= {row, row};
    column0 <= {column, column};
    shift0 <= x_shift;
  end

  // STAGE 1 PRODUCTS
  logic signed [ProductW-1:0] ii1[Terms];
  logic signed [ProductW-1:0] qq1[Terms];
  logic signed [ProductW-1:0] iq1[Terms];
  logic signed [ProductW-1:0] qi1[Terms];
  logic signed [XShiftW-1:0] shift1;

  for (genvar j = 0; j < Terms; j++) begin : g_term
    always_ff @(posedge clk) begin
      ii1[j] <= row0[0][j].i * column0[0][j].i;
      qq1[j] <= row0[1][j].q * column0[1][j].q;
      iq1[j] <= row0[1][j].i * column0[0][j].q;
      qi1[j] <= row0[0][j].q * column0[1][j].i;
    end
  end

  always_ff @(posedge clk) begin
    shift1 <= shift0;
  end

  // STAGE 2 COMPLEX PRODUCTS AND FIRST LEVEL
  logic signed [  PairW-1:0] pair_i2[Terms/2];
  logic signed [  PairW-1:0] pair_q2[Terms/2];
  logic signed [XShiftW-1:0] shift2;

  for (genvar h = 0; h < Terms / 2; h++) begin : g_pair
    always_ff @(posedge clk) begin
      pair_i2[h] <= PairW'(ii1[2*h]) - PairW'(qq1[2*h]) + PairW'(ii1[2*h+1]) - PairW'(qq1[2*h+1]);
      pair_q2[h] <= PairW'(iq1[2*h]) + PairW'(qi1[2*h]) + PairW'(iq1[2*h+1]) + PairW'(qi1[2*h+1]);
    end
  end

  always_ff @(posedge clk) begin
    shift2 <= shift1;
  end

  // STAGE 3 SECOND AND THIRD LEVELS
  logic signed [  QuadW-1:0] quad_i3[2];
  logic signed [  QuadW-1:0] quad_q3[2];
  logic signed [XShiftW-1:0] shift3;

  for (genvar h = 0; h < 2; h++) begin : g_quad
    always_ff @(posedge clk) begin
      quad_i3[h] <= (QuadW'(pair_i2[4*h]) + QuadW'(pair_i2[4*h+1]))
          + (QuadW'(pair_i2[4*h+2]) + QuadW'(pair_i2[4*h+3]));
      quad_q3[h] <= (QuadW'(pair_q2[4*h]) + QuadW'(pair_q2[4*h+1]))
          + (QuadW'(pair_q2[4*h+2]) + QuadW'(pair_q2[4*h+3]));
    end
  end

  always_ff @(posedge clk) begin
    shift3 <= shift2;
  end

  // STAGE 4 SUM
  logic signed [SumW-1:0] sum_i4;
  logic signed [SumW-1:0] sum_q4;
  logic signed [XShiftW-1:0] shift4;

  always_ff @(posedge clk) begin
    sum_i4 <= SumW'(quad_i3[0]) + SumW'(quad_i3[1]);
    sum_q4 <= SumW'(quad_q3[0]) + SumW'(quad_q3[1]);
    shift4 <= shift3;
  end

  // STAGE 5 SHIFT
  // The sum moves by one less than the rounding shift, so that adding one
  // and halving rounds half up. The clamp keeps every saturating value
  // saturating.
  logic signed [ RoundW-1:0] round_i5;
  logic signed [ RoundW-1:0] round_q5;
  logic signed [XShiftW-1:0] amount;

  assign amount = shift4 - XShiftW'(1);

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
    round_i5 <= align(sum_i4, amount);
    round_q5 <= align(sum_q4, amount);
  end

  // STAGE 6 ROUNDING AND SATURATION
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
    x.i <= finish(round_i5);
    x.q <= finish(round_q5);
  end

endmodule
