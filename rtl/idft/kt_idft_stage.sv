// One mixed-radix stage of the IDFT: ping-pong frame buffer, twiddle and serial butterfly.
module kt_idft_stage
  import kt_pkg::*;
  import kt_idft_pkg::*;
  import kt_idft_tables_pkg::*;
#(
    parameter  int STAGE = 0,
    parameter  int Depth = 32,  // output FIFO, covers the issue-to-output latency
    localparam int CreditW = $clog2(Depth + 1)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    output logic           in_ready,
    input  kt_idft_token_t in_token,
    output logic           out_valid,
    input  logic           out_ready,
    output kt_idft_token_t out_token,
    output logic           busy
);

  localparam int Banks = 2;
  localparam int FoldW = KtIdftMantW - 1;
  localparam int TwiddleIndexW = KtIdftCoarseW + KtIdftFineW;
  localparam int PhaseDrop = KtIdftPhaseW - TwiddleIndexW;
  localparam int QuarterW = KtIdftCoarseW - 2;
  localparam int TwProductW = 2 * KtIdftTwW;
  localparam int TwLowW = 11;  // unsigned low part of a twiddle in the twiddle products
  localparam int TwHighW = KtIdftTwW - TwLowW;
  localparam int ZHighW = KtIdftMantW + TwHighW;
  localparam int ZLowW = KtIdftMantW + TwLowW;
  localparam int ZSumW = ZHighW + TwLowW + 1;
  localparam int TwSmallW = KtIdftTwW + KtIdftFineDeficitW + 1;
  localparam int TwCrossW = KtIdftTwW + KtIdftFineImW;
  localparam logic signed [TwProductW-1:0] TwRound = TwProductW'(1) << (KtIdftTwFrac - 1);
  localparam int StoreTopW = KtIdftMantW - KtIdftStoreW + 1;
  localparam int RootLowW = 11;  // signed low part of a root in the lane products
  localparam int RootHighW = KtIdftTwW - RootLowW;
  localparam int PartialHighW = KtIdftZW + RootHighW;
  localparam int PartialLowW = KtIdftZW + RootLowW - 1;  // |z| stays below 1.5 2^22
  localparam int TokenW = $bits(kt_idft_token_t);

  typedef logic signed [KtIdftZW-1:0] z_t;

  // A root component c is kept as high 2^11 + low with low in [-2^10, 2^10).
  typedef struct packed {
    logic signed [RootHighW-1:0] high;
    logic signed [RootLowW-1:0]  low;
  } root_part_t;

  typedef struct packed {
    root_part_t re;
    root_part_t im;
  } root_split_t;
  typedef logic signed [KtIdftAccW-1:0] acc_t;

  // A twiddle component is kept as high 2^11 + low with low in [0, 2^11).
  typedef struct packed {
    logic signed [TwHighW-1:0] high;
    logic [TwLowW-1:0]         low;
  } tw_part_t;

  typedef struct packed {
    tw_part_t re;
    tw_part_t im;
  } tw_split_t;

  // Per-token information that travels beside the data.
  typedef struct packed {
    logic                           first;  // first input of a butterfly
    logic                           close;  // last input of a butterfly
    logic                           frame_last;
    logic [KtIdftRadixW-1:0]        radix;
    logic [KtIdftGrowthW-1:0]       growth;
    logic [KtIdftAddrW-1:0]         out_base;
    logic [KtIdftAddrW-1:0]         out_stride;
    logic [KtIdftIndexW-1:0]        index;
    logic signed [KtIdftExpW-1:0]   exponent;
    logic [KtTagW-1:0]              tag;
  } side_t;

  function automatic logic [FoldW-1:0] fold(logic signed [KtIdftMantW-1:0] value);
    return value[KtIdftMantW-1] ? FoldW'(~value) : FoldW'(value);
  endfunction

  function automatic logic [KtIdftShiftW-1:0] headroom(logic [FoldW-1:0] mask);
    logic [KtIdftShiftW-1:0] shift;
    shift = '0;
    for (int b = 0; b < FoldW; b++) begin
      if (mask[b]) begin
        shift = KtIdftShiftW'(FoldW - 1 - b);
      end
    end
    return shift;
  endfunction

  // Round half to even, for the butterfly outputs whose low bits are often all zero.
  // The value is shifted first and then raised by one where the dropped bits
  // call for it, so that the carry runs over the kept bits only.
  function automatic logic signed [KtIdftMantW-1:0] round_even(acc_t value, logic [5:0] shift);
    logic signed [KtIdftMantW-1:0] kept;
    acc_t                          below;
    logic                          half;
    logic                          rest;
    kept = KtIdftMantW'(value >>> shift);
    below = value & ~({KtIdftAccW{1'b1}} << (shift - 6'd1));
    half = 1'(value >> (shift - 6'd1));
    rest = below != '0;
    return kept + KtIdftMantW'(half && (rest || kept[0]));
  endfunction

  // top bits of a value, which fits a buffer word at the fine scale when they all equal the sign
  function automatic logic fits_store(logic [StoreTopW-1:0] top);
    return (top == '0) || (top == '1);
  endfunction

  function automatic root_part_t split_root(logic signed [KtIdftTwW-1:0] value);
    root_part_t part;
    part.low = value[RootLowW-1:0];
    part.high = RootHighW'(value >>> RootLowW) + RootHighW'(value[RootLowW-1]);
    return part;
  endfunction

  // WRITE SIDE
  logic                           write;
  logic                           wr_bank;
  logic                           wr_first;
  logic [Banks-1:0]               bank_full;
  logic [FoldW-1:0]               wr_mask;
  logic [FoldW-1:0]               wr_mask_next;
  kt_idft_stage_t                 bank_params     [Banks];
  logic [KtIdftShiftW-1:0]        bank_shift      [Banks];
  logic signed [KtIdftExpW-1:0]   bank_exponent   [Banks];
  logic [KtIdftIndexW-1:0]        bank_index      [Banks];
  logic [KtTagW-1:0]              bank_tag        [Banks];

  assign in_ready = !bank_full[wr_bank];
  assign write = in_valid && in_ready;
  assign wr_mask_next = (wr_first ? '0 : wr_mask) | fold(in_token.value.re) | fold(in_token.value.im);

  // READ SIDE
  logic                           rd_bank;
  logic                           issue;
  logic                           frame_start;
  logic                           frame_end;
  logic                           butterfly_end;
  logic                           row_end;
  logic [CreditW-1:0]             credit_used;
  logic                           pop;
  logic [KtIdftRadixW-1:0]        drain;
  kt_idft_stage_t                 rd_params;
  logic [KtIdftRadixW-1:0]        p;
  logic [KtIdftAddrW-1:0]         m;
  logic [KtIdftAddrW:0]           n0;
  logic [KtIdftAddrW-1:0]         rd_addr;
  logic [KtIdftAddrW-1:0]         row_base;
  logic [KtIdftAddrW-1:0]         n0_in_base;
  logic [KtIdftAddrW-1:0]         out_base;
  logic [KtIdftAddrW-1:0]         n0_out_base;
  logic [KtIdftPhaseW-1:0]        phase;
  logic [KtIdftPhaseW-1:0]        phase_n0;
  side_t                          side0;

  assign rd_params = bank_params[rd_bank];
  assign frame_start = (p == '0) && (m == '0) && (n0 == '0);
  assign issue = bank_full[rd_bank] && (credit_used < CreditW'(Depth))
      && !(frame_start && drain >= rd_params.radix);
  assign butterfly_end = p == rd_params.radix - 1'b1;
  assign row_end = butterfly_end && (m == rd_params.span - 1'b1);
  assign frame_end = row_end && (n0 == rd_params.count - 1'b1);

  always_comb begin
    side0.first = p == '0;
    side0.close = butterfly_end;
    side0.frame_last = frame_end;
    side0.radix = rd_params.radix;
    side0.growth = rd_params.growth;
    side0.out_base = out_base;
    side0.out_stride = rd_params.out_stride;
    side0.index = bank_index[rd_bank];
    side0.exponent = bank_exponent[rd_bank] - KtIdftExpW'(bank_shift[rd_bank])
        + KtIdftExpW'(rd_params.growth);
    side0.tag = bank_tag[rd_bank];
  end

  // BANK STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_bank <= 1'b0;
      wr_first <= 1'b1;
      bank_full <= '0;
      rd_bank <= 1'b0;
    end else begin
      if (write) begin
        wr_first <= in_token.last;
        if (in_token.last) begin
          bank_full[wr_bank] <= 1'b1;
          wr_bank <= !wr_bank;
        end
      end
      if (issue && frame_end) begin
        bank_full[rd_bank] <= 1'b0;
        rd_bank <= !rd_bank;
      end
    end
  end

  // Frame information is taken from the last point of the frame.
  always_ff @(posedge clk) begin
    if (write) begin
      wr_mask <= wr_mask_next;
      if (in_token.last) begin
        bank_params[wr_bank] <= kt_idft_length(in_token.index).stage[STAGE];
        bank_shift[wr_bank] <= headroom(wr_mask_next);
        bank_exponent[wr_bank] <= in_token.exponent;
        bank_index[wr_bank] <= in_token.index;
        bank_tag[wr_bank] <= in_token.tag;
      end
    end
  end

  // READ ADDRESSES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p <= '0;
      m <= '0;
      n0 <= '0;
      rd_addr <= '0;
      row_base <= '0;
      n0_in_base <= '0;
      out_base <= '0;
      n0_out_base <= '0;
      phase <= '0;
      phase_n0 <= '0;
      drain <= '0;
    end else begin
      if (drain != '0) begin
        drain <= drain - 1'b1;
      end
      if (issue) begin
        if (!butterfly_end) begin
          p <= p + 1'b1;
          rd_addr <= rd_addr + rd_params.span;
          phase <= phase + phase_n0;
        end else begin
          p <= '0;
          phase <= '0;
          if (!row_end) begin
            m <= m + 1'b1;
            row_base <= row_base + 1'b1;
            rd_addr <= row_base + 1'b1;
            out_base <= out_base + 1'b1;
          end else if (!frame_end) begin
            m <= '0;
            n0 <= n0 + 1'b1;
            n0_in_base <= n0_in_base + rd_params.block;
            row_base <= n0_in_base + rd_params.block;
            rd_addr <= n0_in_base + rd_params.block;
            n0_out_base <= n0_out_base + rd_params.span;
            out_base <= n0_out_base + rd_params.span;
            phase_n0 <= phase_n0 + rd_params.phase_step;
          end else begin
            m <= '0;
            n0 <= '0;
            row_base <= '0;
            rd_addr <= '0;
            n0_in_base <= '0;
            n0_out_base <= '0;
            out_base <= '0;
            phase_n0 <= '0;
            drain <= rd_params.radix - 1'b1;
          end
        end
      end
    end
  end

  // FRAME BUFFERS
  kt_idft_cplx_t bank_rdata[Banks];

  kt_idft_banks u_banks (
      .clk     (clk),
      .write   (write),
      .wr_bank (wr_bank),
      .wr_addr (in_token.addr),
      .wr_value(in_token.value),
      .read    (issue),
      .rd_bank (rd_bank),
      .rd_addr (rd_addr),
      .rd_data (bank_rdata)
  );

  // PIPELINE CONTROL
  // Stage k of these arrays holds the token k edges after its issue.
  localparam int Steps = 11;

  logic                           valid      [1:Steps];
  side_t                          side       [1:Steps];
  logic                           read_bank;
  logic [KtIdftShiftW-1:0]        read_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= Steps; k++) begin
        valid[k] <= 1'b0;
      end
    end else begin
      valid[1] <= issue;
      for (int k = 2; k <= Steps; k++) begin
        valid[k] <= valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    side[1] <= side0;
    for (int k = 2; k <= Steps; k++) begin
      side[k] <= side[k-1];
    end
    read_bank <= rd_bank;
    read_shift <= bank_shift[rd_bank];
  end

  // TWIDDLE
  logic [TwiddleIndexW-1:0]       tw_index;
  logic [1:0]                     quadrant_2;
  kt_idft_tw_t                    quarter_2;
  kt_idft_tw_t                    fine_2;
  kt_idft_tw_t                    coarse_3;
  logic [KtIdftFineDeficitW-1:0]  fine_deficit_3;
  (* keep *) logic signed [KtIdftFineImW-1:0] fine_im_re_3;  // copy for the real part
  (* keep *) logic signed [KtIdftFineImW-1:0] fine_im_im_3;  // copy for the imaginary part
  kt_idft_tw_t                    coarse_4;
  logic signed [TwSmallW-1:0]     tw_small_4 [2];  // coarse factor times the deficit
  logic signed [TwCrossW-1:0]     tw_cross_4 [2];  // coarse factor times the fine imaginary part
  kt_idft_tw_t                    twiddle_4;
  tw_split_t                      twiddle_split_4;
  (* keep *) tw_split_t           twiddle_5;
  (* keep *) tw_split_t           twiddle_cross_5;  // copy for the cross products

  always_ff @(posedge clk) begin
    tw_index <= TwiddleIndexW'((phase + (KtIdftPhaseW'(1) << (PhaseDrop - 1))) >> PhaseDrop);

    quadrant_2 <= tw_index[TwiddleIndexW-1-:2];
    quarter_2 <= kt_idft_coarse(tw_index[KtIdftFineW+:QuarterW]);
    fine_2 <= kt_idft_fine(tw_index[KtIdftFineW-1:0]);

    unique case (quadrant_2)
      2'd0: coarse_3 <= quarter_2;
      2'd1: coarse_3 <= '{re: -quarter_2.im, im: quarter_2.re};
      2'd2: coarse_3 <= '{re: -quarter_2.re, im: -quarter_2.im};
      default: coarse_3 <= '{re: quarter_2.im, im: -quarter_2.re};
    endcase
    fine_deficit_3 <= KtIdftFineDeficitW'((KtIdftTwW'(1) <<< KtIdftTwFrac) - fine_2.re);
    fine_im_re_3 <= KtIdftFineImW'(fine_2.im);
    fine_im_im_3 <= KtIdftFineImW'(fine_2.im);

    // The real part of the fine factor is 2^19 less at most 10, and its imaginary
    // part stays below 2^12, so C F needs no full multiplier.
    coarse_4 <= coarse_3;
    tw_small_4[0] <= coarse_3.re * $signed({1'b0, fine_deficit_3});
    tw_small_4[1] <= coarse_3.im * $signed({1'b0, fine_deficit_3});
    tw_cross_4[0] <= coarse_3.im * fine_im_re_3;
    tw_cross_4[1] <= coarse_3.re * fine_im_im_3;

    twiddle_5 <= twiddle_split_4;
    twiddle_cross_5 <= twiddle_split_4;
  end

  assign twiddle_4.re = KtIdftTwW'(((TwProductW'(coarse_4.re) <<< KtIdftTwFrac) + TwRound
      - TwProductW'(tw_small_4[0]) - TwProductW'(tw_cross_4[0])) >>> KtIdftTwFrac);
  assign twiddle_4.im = KtIdftTwW'(((TwProductW'(coarse_4.im) <<< KtIdftTwFrac) + TwRound
      - TwProductW'(tw_small_4[1]) + TwProductW'(tw_cross_4[1])) >>> KtIdftTwFrac);
  assign twiddle_split_4.re = '{high: twiddle_4.re[KtIdftTwW-1:TwLowW],
                                low: twiddle_4.re[TwLowW-1:0]};
  assign twiddle_split_4.im = '{high: twiddle_4.im[KtIdftTwW-1:TwLowW],
                                low: twiddle_4.im[TwLowW-1:0]};

  // DATA ALIGNMENT
  kt_idft_cplx_t                  value_2;
  kt_idft_cplx_t                  value_3;
  kt_idft_cplx_t                  value_4;
  (* keep *) kt_idft_cplx_t       value_5;
  (* keep *) kt_idft_cplx_t       value_cross_5;  // copy for the cross products
  kt_idft_cplx_t                  read_value;

  assign read_value = bank_rdata[read_bank];

  always_ff @(posedge clk) begin
    value_2.re <= read_value.re <<< read_shift;
    value_2.im <= read_value.im <<< read_shift;
    value_3 <= value_2;
    value_4 <= value_3;
    value_5 <= value_4;
    value_cross_5 <= value_4;
  end

  // TWIDDLE PRODUCT
  // Each product is split at bit 11 of the twiddle, as the lane products are
  // at bit 11 of the root, because the whole 23 x 21 product does not fit one
  // cycle. The two copies of value and twiddle are kept apart, so that every
  // operand bit feeds one multiplier.
  logic signed [ZHighW-1:0]       z_high_6 [4];
  logic signed [ ZLowW-1:0]       z_low_6  [4];
  logic signed [ZSumW-1:0]        z_sum_re;
  logic signed [ZSumW-1:0]        z_sum_im;
  z_t                             z_re;
  z_t                             z_im;

  always_ff @(posedge clk) begin
    z_high_6[0] <= value_5.re * twiddle_5.re.high;
    z_high_6[1] <= value_5.im * twiddle_5.im.high;
    z_high_6[2] <= value_cross_5.re * twiddle_cross_5.im.high;
    z_high_6[3] <= value_cross_5.im * twiddle_cross_5.re.high;
    z_low_6[0] <= value_5.re * $signed({1'b0, twiddle_5.re.low});
    z_low_6[1] <= value_5.im * $signed({1'b0, twiddle_5.im.low});
    z_low_6[2] <= value_cross_5.re * $signed({1'b0, twiddle_cross_5.im.low});
    z_low_6[3] <= value_cross_5.im * $signed({1'b0, twiddle_cross_5.re.low});
  end

  assign z_sum_re = ((ZSumW'(z_high_6[0]) - ZSumW'(z_high_6[1])) <<< TwLowW)
      + (ZSumW'(z_low_6[0]) - ZSumW'(z_low_6[1])) + (ZSumW'(1) <<< (KtIdftTwFrac - 1));
  assign z_sum_im = ((ZSumW'(z_high_6[2]) + ZSumW'(z_high_6[3])) <<< TwLowW)
      + (ZSumW'(z_low_6[2]) + ZSumW'(z_low_6[3])) + (ZSumW'(1) <<< (KtIdftTwFrac - 1));

  always_ff @(posedge clk) begin
    z_re <= KtIdftZW'(z_sum_re >>> KtIdftTwFrac);
    z_im <= KtIdftZW'(z_sum_im >>> KtIdftTwFrac);
  end

  // BUTTERFLY LANES
  // Lane q multiplies input p by the root of exponent q p mod r, kept by adding q per input.
  function automatic int stage_lanes();
    int lanes;
    lanes = 1;
    for (int index = 0; index < KtIdftLengths; index++) begin
      if (int'(kt_idft_length(KtIdftIndexW'(index)).stage[STAGE].radix) > lanes) begin
        lanes = int'(kt_idft_length(KtIdftIndexW'(index)).stage[STAGE].radix);
      end
    end
    return lanes;
  endfunction

  localparam int Lanes = stage_lanes();  // largest radix of this stage
  localparam int HoldSlots = 1 << KtIdftRadixW;  // one per value of emit_q

  acc_t                           acc_re        [KtIdftMaxRadix];
  acc_t                           acc_im        [KtIdftMaxRadix];
  acc_t                           hold_re       [HoldSlots];
  acc_t                           hold_im       [HoldSlots];

  for (genvar q = 0; q < Lanes; q++) begin : g_lane
    logic [KtIdftRadixW-1:0]        lane_exp;
    logic [KtIdftRadixW-1:0]        exp_next;
    logic [KtIdftRadixW:0]          exp_sum;
    logic signed [PartialHighW-1:0] lane_high_9[4];
    logic signed [ PartialLowW-1:0] lane_low_9 [4];
    acc_t                           sum_re;
    acc_t                           sum_im;

    assign exp_sum = {1'b0, lane_exp} + (KtIdftRadixW + 1)'(q);
    assign exp_next = side[7].first ? '0
        : (exp_sum >= {1'b0, side[7].radix}) ? KtIdftRadixW'(exp_sum - {1'b0, side[7].radix})
        : KtIdftRadixW'(exp_sum);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_exp <= '0;
      end else if (valid[7]) begin
        lane_exp <= exp_next;
      end
    end

    // Each product is split at bit 11 of the root, because the whole product
    // had no slack in one cycle. The partial products are summed over the next
    // two steps, in pairs and then across the split, because one four-operand
    // sum of 46 bits had no slack either. Every lane keeps its own copy of z,
    // and the products of z_re and of z_im read separate copies of the root,
    // so that no operand register is shared between lanes and every root bit
    // feeds one product. The copies are marked keep, because synthesis
    // otherwise joins equal registers into one of high fanout.
    kt_idft_tw_t root;
    root_split_t root_split;
    (* keep *) z_t lane_z_re_8;
    (* keep *) z_t lane_z_im_8;
    (* keep *) root_split_t root_by_re_8;  // root read by the products of z_re
    (* keep *) root_split_t root_by_im_8;  // root read by the products of z_im

    assign root = (q < side[7].radix) ? kt_idft_root(side[7].radix, exp_next) : '0;
    assign root_split = '{re: split_root(root.re), im: split_root(root.im)};

    always_ff @(posedge clk) begin
      lane_z_re_8 <= z_re;
      lane_z_im_8 <= z_im;
      root_by_re_8 <= root_split;
      root_by_im_8 <= root_split;
    end

    always_ff @(posedge clk) begin
      lane_high_9[0] <= lane_z_re_8 * root_by_re_8.re.high;
      lane_high_9[1] <= lane_z_im_8 * root_by_im_8.im.high;
      lane_high_9[2] <= lane_z_re_8 * root_by_re_8.im.high;
      lane_high_9[3] <= lane_z_im_8 * root_by_im_8.re.high;
      lane_low_9[0] <= lane_z_re_8 * root_by_re_8.re.low;
      lane_low_9[1] <= lane_z_im_8 * root_by_im_8.im.low;
      lane_low_9[2] <= lane_z_re_8 * root_by_re_8.im.low;
      lane_low_9[3] <= lane_z_im_8 * root_by_im_8.re.low;
    end

    logic signed [PartialHighW:0] pair_high_re_10;
    logic signed [PartialHighW:0] pair_high_im_10;
    logic signed [ PartialLowW:0] pair_low_re_10;
    logic signed [ PartialLowW:0] pair_low_im_10;
    acc_t                         term_re_11;
    acc_t                         term_im_11;

    always_ff @(posedge clk) begin
      pair_high_re_10 <= (PartialHighW + 1)'(lane_high_9[0]) - (PartialHighW + 1)'(lane_high_9[1]);
      pair_high_im_10 <= (PartialHighW + 1)'(lane_high_9[2]) + (PartialHighW + 1)'(lane_high_9[3]);
      pair_low_re_10 <= (PartialLowW + 1)'(lane_low_9[0]) - (PartialLowW + 1)'(lane_low_9[1]);
      pair_low_im_10 <= (PartialLowW + 1)'(lane_low_9[2]) + (PartialLowW + 1)'(lane_low_9[3]);
    end

    always_ff @(posedge clk) begin
      term_re_11 <= (acc_t'(pair_high_re_10) <<< RootLowW) + acc_t'(pair_low_re_10);
      term_im_11 <= (acc_t'(pair_high_im_10) <<< RootLowW) + acc_t'(pair_low_im_10);
    end

    // The accumulator is cleared by reset and by the input that closes a
    // butterfly, so the next first input adds to zero. A select on the flag
    // here sat in front of the 40-bit carry chain behind a net of 800 loads.
    assign sum_re = acc_re[q] + term_re_11;
    assign sum_im = acc_im[q] + term_im_11;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        acc_re[q] <= '0;
        acc_im[q] <= '0;
      end else if (valid[11]) begin
        acc_re[q] <= side[11].close ? '0 : sum_re;
        acc_im[q] <= side[11].close ? '0 : sum_im;
      end
    end

    always_ff @(posedge clk) begin
      if (valid[11] && side[11].close) begin
        hold_re[q] <= sum_re;
        hold_im[q] <= sum_im;
      end
    end
  end

  // No length of this stage reaches these lanes, which would otherwise keep
  // their operand copies and multipliers.
  for (genvar q = Lanes; q < KtIdftMaxRadix; q++) begin : g_idle_lane
    always_ff @(posedge clk) begin
      acc_re[q] <= '0;
      acc_im[q] <= '0;
    end
  end

  // Hold entries past the largest radix read as zero, so that the output
  // select has a defined value for every emit_q.
  for (genvar q = Lanes; q < HoldSlots; q++) begin : g_idle_hold
    always_ff @(posedge clk) begin
      hold_re[q] <= '0;
      hold_im[q] <= '0;
    end
  end

  // OUTPUT ORDER
  // A butterfly's r results leave one per cycle. The next close comes r or
  // more cycles later, because the reader holds a new frame until the drain
  // count allows it, so hold is never overwritten before it is sent.
  logic                           load;
  logic [KtIdftGrowthW-1:0]       hold_growth;
  logic [KtIdftAddrW-1:0]         hold_stride;
  logic [KtIdftIndexW-1:0]        hold_index;
  logic signed [KtIdftExpW-1:0]   hold_exponent;
  logic [KtTagW-1:0]              hold_tag;
  logic                           hold_frame_last;
  logic [KtIdftRadixW-1:0]        emit_left;
  logic [KtIdftRadixW-1:0]        emit_q;
  logic [KtIdftAddrW-1:0]         emit_addr;
  (* keep *) logic [5:0]          fine_shift_re;  // rounding shifts, one copy per rounder
  (* keep *) logic [5:0]          fine_shift_im;
  (* keep *) logic [5:0]          coarse_shift_re;
  (* keep *) logic [5:0]          coarse_shift_im;
  logic                           round_valid;
  kt_idft_token_t                 round_token;  // value at the coarse scale
  kt_idft_cplx_t                  round_fine;
  logic                           emit_valid;
  kt_idft_token_t                 emit_token;
  logic [CreditW-1:0]             fifo_count;
  logic                           fifo_ready;

  assign load = valid[11] && side[11].close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_left <= '0;
      emit_q <= '0;
      round_valid <= 1'b0;
      emit_valid <= 1'b0;
    end else begin
      round_valid <= emit_left != '0;
      emit_valid <= round_valid;
      if (load) begin
        emit_left <= side[11].radix;
        emit_q <= '0;
      end else if (emit_left != '0) begin
        emit_left <= emit_left - 1'b1;
        emit_q <= emit_q + 1'b1;
      end
    end
  end

  // Each result is rounded at both scales, and the fine one is kept where
  // both of its parts fit a buffer word.
  always_ff @(posedge clk) begin
    if (emit_left != '0) begin
      round_fine.re <= round_even(hold_re[emit_q], fine_shift_re);
      round_fine.im <= round_even(hold_im[emit_q], fine_shift_im);
      round_token.value.re <= round_even(hold_re[emit_q], coarse_shift_re) <<< KtIdftCoarseShift;
      round_token.value.im <= round_even(hold_im[emit_q], coarse_shift_im) <<< KtIdftCoarseShift;
      round_token.addr <= emit_addr;
      round_token.index <= hold_index;
      round_token.exponent <= hold_exponent;
      round_token.tag <= hold_tag;
      round_token.last <= hold_frame_last && (emit_left == 1);
    end
    if (round_valid) begin
      emit_token <= round_token;
      if (fits_store(round_fine.re[KtIdftMantW-1-:StoreTopW])
          && fits_store(round_fine.im[KtIdftMantW-1-:StoreTopW])) begin
        emit_token.value <= round_fine;
      end
    end
    if (load) begin
      hold_growth <= side[11].growth;
      fine_shift_re <= 6'(KtIdftTwFrac) + 6'(side[11].growth);
      fine_shift_im <= 6'(KtIdftTwFrac) + 6'(side[11].growth);
      coarse_shift_re <= 6'(KtIdftTwFrac + KtIdftCoarseShift) + 6'(side[11].growth);
      coarse_shift_im <= 6'(KtIdftTwFrac + KtIdftCoarseShift) + 6'(side[11].growth);
      hold_stride <= side[11].out_stride;
      hold_index <= side[11].index;
      hold_exponent <= side[11].exponent;
      hold_tag <= side[11].tag;
      hold_frame_last <= side[11].frame_last;
      emit_addr <= side[11].out_base;
    end else if (emit_left != '0) begin
      emit_addr <= emit_addr + hold_stride;
    end
  end

  // OUTPUT FIFO
  // Every issue reserves one FIFO entry, so the FIFO never refuses a result.
  kt_fifo #(
      .WIDTH(TokenW),
      .DEPTH(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_valid),
      .in_ready (fifo_ready),
      .in_data  (emit_token),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_token),
      .count    (fifo_count)
  );

  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_used <= '0;
    end else if (issue != pop) begin
      credit_used <= issue ? credit_used + 1'b1 : credit_used - 1'b1;
    end
  end

  assign busy = (bank_full != '0) || !wr_first || (credit_used != '0);

endmodule
