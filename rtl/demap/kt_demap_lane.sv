// Max-log LLRs of one layer-RE, nine register stages deep.
module kt_demap_lane
  import kt_pkg::*;
#(
    localparam int LATENCY = 9
) (
    input  logic                                   clk,
    input  kt_iq16_t                               x,
    input  logic        [   KtMuW-1:0]             mu,
    input  logic        [KtScaleW-1:0]             scale,
    input  logic signed [KtShiftW-1:0]             shift,
    input  kt_mod_e                                modulation,
    input  logic                                   erase,
    output logic        [ KtMaxQm-1:0][KtLlrW-1:0] llr
);

  localparam int Dims = 2;  // I and Q
  localparam int BitsPerDim = KtMaxQm / Dims;
  localparam int MaxHalf = 7;  // largest threshold over 2, 256QAM
  localparam int Thresholds = 2 * MaxHalf + 1;
  localparam int KxW = 32;
  localparam int ThrW = KtMuW + 3;
  localparam int PairW = 5;  // half sum and half difference of two levels
  localparam int VW = 33;
  localparam int WW = KtScaleW + PairW;
  localparam int SliceW = 11;  // v in three slices, the lower two unsigned
  localparam int WeightLowW = 11;  // cm (a0 - a1) / 2 in two halves, the lower unsigned
  localparam int ProdW = VW + WW;
  localparam int RoundW = 10;  // before the final halving, saturating
  localparam int MaxLeft = 9;
  localparam int MaxRight = ProdW;

  // a named signed element type keeps array selects signed
  typedef logic signed [SliceW+WW:0] part_t;

  // round(2^12 K) per modulation
  localparam logic [15:0] KScale[4] = '{16'd5793, 16'd12953, 16'd26545, 16'd53405};

  // LEVEL TABLE
  // Level of a bit pattern, per TS 38.211 sec. 5.1, with bit c of the
  // dimension in bit c of the pattern.
  function automatic int level_of(int m, int pattern);
    int r;
    r = 1 - 2 * ((pattern >> (m - 1)) & 1);
    for (int c = m - 2; c >= 0; c--) begin
      r = (1 - 2 * ((pattern >> c) & 1)) * ((1 << (m - 1 - c)) - r);
    end
    return r;
  endfunction

  // For the interval n between thresholds, the nearest level with bit c at 0
  // and at 1 are constant. The entry holds (a0 + a1) / 2 and (a0 - a1) / 2.
  typedef logic [2*PairW-1:0] pair_t;
  typedef pair_t [3:0][BitsPerDim-1:0][15:0] pair_table_t;

  function automatic pair_table_t build_pairs();
    pair_table_t table_out = '0;
    for (int code = 0; code < 4; code++) begin
      int m = code + 1;
      int levels = 1 << m;
      for (int c = 0; c < m; c++) begin
        for (int n = 0; n < levels; n++) begin
          int point = 2 * n - (levels - 1);
          int best[2];
          int best_distance[2];
          best_distance[0] = 1 << 20;
          best_distance[1] = 1 << 20;
          best[0] = 0;
          best[1] = 0;
          for (int pattern = 0; pattern < levels; pattern++) begin
            bit b = 1'((pattern >> c) & 1);
            int a = level_of(m, pattern);
            int distance = (a > point) ? a - point : point - a;
            if (distance < best_distance[b] || (distance == best_distance[b] && a < best[b])) begin
              best[b] = a;
              best_distance[b] = distance;
            end
          end
          table_out[code][c][n] = {
            PairW'((best[0] + best[1]) / 2), PairW'((best[0] - best[1]) / 2)
          };
        end
      end
    end
    return table_out;
  endfunction

  localparam pair_table_t PairTable = build_pairs();

  // Thresholds between levels at 2k for k of magnitude at most 2^(m-1) - 1.
  function automatic logic [Thresholds-1:0] threshold_mask(kt_mod_e code);
    logic [Thresholds-1:0] mask;
    int half = (1 << int'(code)) - 1;
    for (int k = -MaxHalf; k <= MaxHalf; k++) begin
      mask[k+MaxHalf] = (k >= -half) && (k <= half);
    end
    return mask;
  endfunction

  // STAGE 1 SCALED SYMBOL AND MU MULTIPLES
  logic signed [KxW-1:0] kx1[Dims];
  logic [ThrW-1:0] multiple1[MaxHalf+1];
  logic mu_zero1;
  logic [KtMuW-1:0] mu1;
  logic [KtScaleW-1:0] scale1;
  logic signed [KtShiftW-1:0] shift1;
  kt_mod_e modulation1;
  logic erase1;

  always_ff @(posedge clk) begin
    kx1[0] <= $signed({1'b0, KScale[modulation]}) * x.i;
    kx1[1] <= $signed({1'b0, KScale[modulation]}) * x.q;
    multiple1[0] <= '0;
    multiple1[1] <= ThrW'(mu);
    multiple1[2] <= ThrW'(mu) << 1;
    multiple1[3] <= (ThrW'(mu) << 1) + ThrW'(mu);
    multiple1[4] <= ThrW'(mu) << 2;
    multiple1[5] <= (ThrW'(mu) << 2) + ThrW'(mu);
    multiple1[6] <= (ThrW'(mu) << 2) + (ThrW'(mu) << 1);
    multiple1[7] <= (ThrW'(mu) << 3) - ThrW'(mu);
    mu_zero1 <= mu == '0;
    mu1 <= mu;
    scale1 <= scale;
    shift1 <= shift;
    modulation1 <= modulation;
    erase1 <= erase;
  end

  // STAGE 2 THRESHOLD COMPARISONS
  // A point exactly on a threshold compares low, which selects the smaller
  // level of the tie. With mu zero every distance ties, so every comparison
  // is forced low.
  logic [Thresholds-1:0] above2[Dims];
  logic signed [KxW-1:0] kx2[Dims];
  logic [KtMuW-1:0] mu2;
  logic [KtScaleW-1:0] scale2;
  logic signed [KtShiftW-1:0] shift2;
  kt_mod_e modulation2;
  logic erase2;

  for (genvar d = 0; d < Dims; d++) begin : g_compare
    for (genvar k = -MaxHalf; k <= MaxHalf; k++) begin : g_threshold
      localparam int Magnitude = (k < 0) ? -k : k;
      logic signed [KxW:0] threshold;

      logic signed [KxW:0] magnitude;

      assign magnitude = (KxW + 1)'($signed({1'b0, multiple1[Magnitude], 9'b0}));
      assign threshold = (k < 0) ? -magnitude : magnitude;

      always_ff @(posedge clk) begin
        above2[d][k+MaxHalf] <= !mu_zero1 && ((KxW + 1)'(kx1[d]) > threshold);
      end
    end

    always_ff @(posedge clk) begin
      kx2[d] <= kx1[d];
    end
  end

  always_ff @(posedge clk) begin
    mu2 <= mu1;
    scale2 <= scale1;
    shift2 <= shift1;
    modulation2 <= modulation1;
    erase2 <= erase1;
  end

  // STAGE 3 NEAREST LEVEL PAIRS
  logic signed [PairW-1:0] half_sum3[Dims][BitsPerDim];
  logic signed [PairW-1:0] half_diff3[Dims][BitsPerDim];
  logic signed [KxW-1:0] kx3[Dims];
  logic [KtMuW-1:0] mu3;
  logic [KtScaleW-1:0] scale3;
  logic signed [KtShiftW-1:0] shift3;
  logic [KtMaxQm-1:0] keep3;

  for (genvar d = 0; d < Dims; d++) begin : g_select
    logic [Thresholds-1:0] used;
    logic [3:0] interval;

    // the comparisons form a thermometer code, so their count is the interval
    assign used = above2[d] & threshold_mask(modulation2);
    always_comb begin
      interval = '0;
      for (int k = 0; k < Thresholds; k++) begin
        interval = interval + 4'(used[k]);
      end
    end

    for (genvar c = 0; c < BitsPerDim; c++) begin : g_bit
      pair_t pair;

      assign pair = PairTable[modulation2][c][interval];

      always_ff @(posedge clk) begin
        half_sum3[d][c]  <= pair[2*PairW-1:PairW];
        half_diff3[d][c] <= pair[PairW-1:0];
      end
    end

    always_ff @(posedge clk) begin
      kx3[d] <= kx2[d];
    end
  end

  // bit j of the symbol is bit j / 2 of dimension j mod 2
  always_ff @(posedge clk) begin
    for (int j = 0; j < KtMaxQm; j++) begin
      keep3[j] <= !erase2 && (j < 2 * (int'(modulation2) + 1));
    end
    mu3 <= mu2;
    scale3 <= scale2;
    shift3 <= shift2;
  end

  // STAGES 4 TO 9 PER BIT
  logic [LATENCY-5:0][KtMaxQm-1:0] keep;  // stage 4 onwards
  logic signed [KtShiftW-1:0] shift4;
  logic signed [KtShiftW-1:0] shift5;
  logic signed [KtShiftW-1:0] shift6;
  logic signed [KtShiftW-1:0] shift7;

  always_ff @(posedge clk) begin
    keep   <= {keep[LATENCY-6:0], keep3};
    shift4 <= shift3;
    shift5 <= shift4;
    shift6 <= shift5;
    shift7 <= shift6;
  end

  for (genvar d = 0; d < Dims; d++) begin : g_dim
    logic signed [KxW-1:0] kx4;

    always_ff @(posedge clk) begin
      kx4 <= kx3[d];
    end

    for (genvar c = 0; c < BitsPerDim; c++) begin : g_bit
      localparam int J = 2 * c + d;

      logic signed [KtMuW+PairW:0] mu_sum4;
      logic signed [WW-1:0] weight4;
      (* keep *) logic signed [VW-1:0] distance5;
      (* keep *) logic signed [VW-1:0] distance5_copy;
      logic signed [WW-1:0] weight5;
      part_t part6[3];
      logic signed [ProdW-1:0] product7;
      logic signed [ProdW+MaxLeft-1:0] shifted;
      logic signed [RoundW-1:0] rounded8;
      logic signed [RoundW:0] halved;
      logic signed [KtShiftW+1:0] right_amount;
      logic [KtShiftW+1:0] left_amount;
      logic [KtShiftW+1:0] left_limited;
      logic [KtShiftW+1:0] right_limited;
      logic signed [KtLlrW-1:0] llr9;

      // mu16 (a0 + a1) / 2 and cm (a0 - a1) / 2
      always_ff @(posedge clk) begin
        mu_sum4 <= $signed({1'b0, mu3}) * half_sum3[d][c];
        weight4 <= $signed({1'b0, scale3}) * half_diff3[d][c];
      end

      // v / 2 = kx - 256 mu16 (a0 + a1) / 2
      always_ff @(posedge clk) begin
        distance5 <= VW'(kx4) - (VW'(mu_sum4) <<< 8);
        distance5_copy <= VW'(kx4) - (VW'(mu_sum4) <<< 8);
        weight5 <= weight4;
      end

      // (a0 - a1) v cm / 4 as three partial products, because a 17 x 21 product is too slow for
      // one stage at the slow corner. Each slice of v is taken from two register copies, one
      // per half of the weight, so that no distance bit drives a whole row of the products.
      logic signed [SliceW:0] slice[3];
      logic signed [SliceW:0] slice_copy[3];
      logic signed [WeightLowW:0] weight_low;
      logic signed [WW-WeightLowW-1:0] weight_high;

      assign slice[0] = $signed({1'b0, distance5[SliceW-1:0]});
      assign slice[1] = $signed({1'b0, distance5[2*SliceW-1:SliceW]});
      assign slice[2] = (SliceW + 1)'($signed(distance5[VW-1:2*SliceW]));
      assign slice_copy[0] = $signed({1'b0, distance5_copy[SliceW-1:0]});
      assign slice_copy[1] = $signed({1'b0, distance5_copy[2*SliceW-1:SliceW]});
      assign slice_copy[2] = (SliceW + 1)'($signed(distance5_copy[VW-1:2*SliceW]));
      assign weight_low = $signed({1'b0, weight5[WeightLowW-1:0]});
      assign weight_high = weight5[WW-1:WeightLowW];

      always_ff @(posedge clk) begin
        for (int s = 0; s < 3; s++) begin
          part6[s] <= part_t'(slice[s] * weight_low)
              + (part_t'(slice_copy[s] * weight_high) <<< WeightLowW);
        end
      end

      always_ff @(posedge clk) begin
        product7 <= (ProdW'(part6[2]) <<< (2 * SliceW)) + (ProdW'(part6[1]) <<< SliceW) +
            ProdW'(part6[0]);
      end

      // LLR = rnd(4 P, csh) = rnd(P, csh - 2), shifted by one less than the
      // rounding shift so that adding one and halving rounds half up. A left
      // shift past MaxLeft saturates any non-zero product, and a right shift
      // past the product width leaves only the sign.
      assign right_amount = (KtShiftW + 2)'(shift7) - (KtShiftW + 2)'(3);

      assign left_amount = -right_amount;
      assign left_limited = (left_amount > (KtShiftW + 2)'(MaxLeft)) ? (KtShiftW + 2)'(MaxLeft)
                                                                     : left_amount;
      assign right_limited = (right_amount > (KtShiftW + 2)'(MaxRight)) ? (KtShiftW + 2)'(MaxRight)
                                                                        : right_amount;

      always_comb begin
        if (right_amount < 0) begin
          shifted = (ProdW + MaxLeft)'(product7) <<< left_limited;
        end else begin
          shifted = (ProdW + MaxLeft)'(product7) >>> right_limited;
        end
      end

      always_ff @(posedge clk) begin
        if (shifted > (ProdW + MaxLeft)'(2 ** (RoundW - 1) - 1)) begin
          rounded8 <= RoundW'(2 ** (RoundW - 1) - 1);
        end else if (shifted < -(ProdW + MaxLeft)'(2 ** (RoundW - 1))) begin
          rounded8 <= RoundW'(-(2 ** (RoundW - 1)));
        end else begin
          rounded8 <= RoundW'(shifted);
        end
      end

      assign halved = ((RoundW + 1)'(rounded8) + (RoundW + 1)'(1)) >>> 1;

      always_ff @(posedge clk) begin
        if (!keep[LATENCY-5][J]) begin
          llr9 <= '0;
        end else if (halved > (RoundW + 1)'(127)) begin
          llr9 <= 8'sd127;
        end else if (halved < -(RoundW + 1)'(127)) begin
          llr9 <= -8'sd127;
        end else begin
          llr9 <= KtLlrW'(halved);
        end
      end

      assign llr[J] = llr9;
    end
  end

endmodule
