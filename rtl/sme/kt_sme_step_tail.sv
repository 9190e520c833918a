// Dot product tail of the step engine: I - T into R', Z + R'B into P, and the bit count of each term.
module kt_sme_step_tail
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  kt_step_meta_t                         meta_early,          // a stage ahead of meta_in
    input  kt_step_meta_t                         meta_in,
    input  logic                                  valid_in,
    input  kt_cdot_t       [ArrayLanes-1:0]       mac_sum,
    input  kt_cdot_t       [ArrayLanes-1:0]       mac_high,

    // stage 1: entries of R' and P
    output kt_step_meta_t                         meta1,
    output logic                                  valid1,
    output kt_cm18_t                              ident          [StepLanes],
    output logic                                  range_event,         // R' left its range
    output kt_cp_t                                p_data         [StepLanes],

    // stage 2: entries of R' for the norm
    output kt_step_meta_t                         meta2,
    output logic                                  valid2,
    output kt_cm18_t                              residual2      [StepLanes],

    // end of a term
    output logic                                  term_event,
    output logic                                  term_event_buffer,
    output logic                                  term_event_final,
    output logic           [     StepBitsW-1:0]   term_event_bits,
    output logic                                  term_event_nonzero   // some component of P is not zero
);

  localparam int Lanes = StepLanes;
  localparam int BitsW = StepBitsW;
  localparam int RowShiftMax = 22;  // left shift of T that saturates R' already

  // DOT PRODUCTS
  kt_cdot_t dot_sum[Lanes];
  logic dot_split;

  assign dot_split = meta_in.layers <= 5'(SplitLayers);

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (dot_split) begin
        dot_sum[l] = l[0] ? mac_high[l/2] : mac_sum[l/2];
      end else begin
        dot_sum[l] = (l < ArrayLanes) ? mac_sum[l] : '0;
      end
    end
  end

  // Z TERM OF P
  // rnd(Z_ij, we - ze - 17) needs no dot product, so it is shifted beside
  // the last stage of the dot products. Its rounding bit enters the low
  // half of P as the carry in.
  typedef struct packed {
    logic signed [PW-1:0] value;
    logic                 up;
  } z_part_t;

  z_part_t z_part_i[Lanes];
  z_part_t z_part_q[Lanes];

  function automatic z_part_t shift_z(logic signed [KtMantW-1:0] value, int shift);
    z_part_t part;
    logic signed [PW-1:0] moved;
    part = '0;
    if (shift <= 0) begin
      part.value = PW'(value) <<< (-shift);
    end else if (shift <= KtMantW) begin
      moved = PW'(value) >>> (shift - 1);
      part.up = moved[0];
      part.value = moved >>> 1;
    end
    return part;
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      z_part_i[l] <= shift_z(meta_early.z_value[l].i, int'(meta_early.shift));
      z_part_q[l] <= shift_z(meta_early.z_value[l].q, int'(meta_early.shift));
    end
  end

  // STAGE 1 SHIFT OF T AND THE LOW HALF OF P
  // T is rounded by -ze, and I - T saturates to R'. The shift keeps the
  // rounding bit apart and only the low bits of a value that can still
  // land inside the range, so the next stage adds no more than 21 bits.
  // P = rnd(Z_ij) + the dot product is added in two halves over two
  // stages, the carry between them registered.
  localparam int LowPW = PW / 2;
  localparam int HighPW = PW - LowPW;
  localparam int TW = KtMantW + 1;
  localparam int IdentW = TW + 2;

  typedef struct packed {
    logic                 above;  // at or past 2^18
    logic                 below;  // below -2^18
    logic                 up;
    logic signed [TW-1:0] value;
  } t_part_t;

  typedef struct packed {
    logic [LowPW:0]           low;  // with the carry out
    logic signed [HighPW-1:0] z_high;
    logic signed [HighPW-1:0] dot_high;
  } p_half_t;

  function automatic t_part_t shift_t(wide_t value, int shift);
    t_part_t part;
    wide_t moved;
    part = '0;
    moved = '0;
    if (shift <= 0) begin
      moved = value <<< (-shift);
    end else if (shift < WideW) begin
      moved = value >>> (shift - 1);
      part.up = moved[0];
      moved = moved >>> 1;
    end
    part.above = !moved[WideW-1] && moved[WideW-2:TW-1] != '0;
    part.below = moved[WideW-1] && !(&moved[WideW-2:TW-1]);
    part.value = moved[TW-1:0];
    return part;
  endfunction

  // The imaginary part of T is minus that of the sum, and -rnd(-x) is x
  // rounded half down: floor(x / 2^s), plus one only past the half. So the
  // imaginary part of R' needs no negation ahead of its shift, only a test
  // of the bits below the half.
  function automatic t_part_t shift_conj_t(wide_t value, int shift);
    t_part_t part;
    wide_t moved;
    wide_t below_half;
    part = '0;
    moved = '0;
    if (shift <= 0) begin
      moved = value <<< (-shift);
    end else if (shift < WideW) begin
      moved = value >>> (shift - 1);
      below_half = value & ~(~wide_t'(0) << (shift - 1));
      part.up = moved[0] && below_half != '0;
      moved = moved >>> 1;
    end
    part.above = !moved[WideW-1] && moved[WideW-2:TW-1] != '0;
    part.below = moved[WideW-1] && !(&moved[WideW-2:TW-1]);
    part.value = moved[TW-1:0];
    return part;
  endfunction

  // the imaginary part of R' from shift_conj_t, and whether it left the range
  function automatic logic [KtMantW:0] finish_conj_t(t_part_t part);
    logic signed [IdentW-1:0] sum;
    logic signed [KtMantW-1:0] result;
    logic outside;
    sum = IdentW'(part.value) + IdentW'(part.up);
    outside = part.above || part.below || sum > IdentW'(MantMax) || sum < -IdentW'(MantMax);
    if (part.above || (!part.below && sum > IdentW'(MantMax))) begin
      result = KtMantW'(MantMax);
    end else if (part.below || sum < -IdentW'(MantMax)) begin
      result = -KtMantW'(MantMax);
    end else begin
      result = KtMantW'(sum);
    end
    return {outside, result};
  endfunction

  // 2^17 on the diagonal, less the rounded T, and whether it left the range
  function automatic logic [KtMantW:0] finish_t(t_part_t part, logic diagonal);
    logic signed [IdentW-1:0] difference;
    logic signed [KtMantW-1:0] result;
    logic outside;
    difference = (diagonal ? IdentW'(1 << 17) : '0) - IdentW'(part.value) - IdentW'(part.up);
    outside = part.above || part.below || difference > IdentW'(MantMax) || difference < -IdentW'(MantMax);
    if (part.above || (!part.below && difference < -IdentW'(MantMax))) begin
      result = -KtMantW'(MantMax);
    end else if (part.below || difference > IdentW'(MantMax)) begin
      result = KtMantW'(MantMax);
    end else begin
      result = KtMantW'(difference);
    end
    return {outside, result};
  endfunction

  function automatic p_half_t add_low(z_part_t z_value, logic signed [DotW-1:0] dot_value);
    p_half_t half;
    logic signed [PW-1:0] dot_wide;
    dot_wide = PW'(dot_value);
    half.low = (LowPW + 1)'(z_value.value[LowPW-1:0]) + (LowPW + 1)'(dot_wide[LowPW-1:0])
        + (LowPW + 1)'(z_value.up);
    half.z_high = z_value.value[PW-1:LowPW];
    half.dot_high = dot_wide[PW-1:LowPW];
    return half;
  endfunction

  function automatic logic signed [PW-1:0] add_high(p_half_t half);
    logic signed [HighPW-1:0] high;
    high = half.z_high + half.dot_high + HighPW'(half.low[LowPW]);
    return {high, half.low[LowPW-1:0]};
  endfunction

  t_part_t t_part_i[Lanes];
  t_part_t t_part_q[Lanes];
  p_half_t half1_i[Lanes];
  p_half_t half1_q[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= valid_in;
    end
  end

  always_ff @(posedge clk) begin
    kt_step_meta_t m;
    int amount;
    m = meta_in;
    amount = int'(m.shift);
    if (amount < -RowShiftMax) begin
      amount = -RowShiftMax;
    end
    meta1 <= m;
    for (int l = 0; l < Lanes; l++) begin
      t_part_i[l] <= shift_t(wide_t'(dot_sum[l].i), amount);
      t_part_q[l] <= shift_conj_t(wide_t'(dot_sum[l].q), amount);
      half1_i[l] <= add_low(z_part_i[l], dot_sum[l].i);
      half1_q[l] <= add_low(z_part_q[l], dot_sum[l].q);
    end
  end

  // STAGE 2 R' AND P
  kt_cp_t p2[Lanes];
  logic [Lanes-1:0] out_of_range;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [KtMantW:0] finished_i;
      logic [KtMantW:0] finished_q;
      finished_i = finish_t(t_part_i[l], meta1.row[l] == meta1.col[l]);
      finished_q = finish_conj_t(t_part_q[l]);
      ident[l].i = finished_i[KtMantW-1:0];
      ident[l].q = finished_q[KtMantW-1:0];
      out_of_range[l] = meta1.ok[l] && (finished_i[KtMantW] || finished_q[KtMantW]);
    end
  end


  assign range_event = valid1 && meta1.residual && |out_of_range;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      p_data[l].i = add_high(half1_i[l]);
      p_data[l].q = add_high(half1_q[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    meta2 <= meta1;
    for (int l = 0; l < Lanes; l++) begin
      residual2[l] <= ident[l];
      p2[l] <= p_data[l];
    end
  end

  // STAGE 3 L OF A TERM
  kt_step_meta_t meta3;
  logic valid3;
  // The largest nbits over the group is nbits of the OR of the folded
  // components, so the stage keeps one OR word instead of eight counts.
  logic [PW-1:0] folded3;
  logic [Lanes-1:0] nonzero3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    logic [PW-1:0] folded;
    meta3 <= meta2;
    folded = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (meta2.ok[l]) begin
        folded |= p2[l].i[PW-1] ? ~p2[l].i : p2[l].i;
        folded |= p2[l].q[PW-1] ? ~p2[l].q : p2[l].q;
      end
      nonzero3[l] <= meta2.ok[l] && (p2[l].i != '0 || p2[l].q != '0);
    end
    folded3 <= folded;
  end

  logic [BitsW-1:0] group_bits;
  logic [BitsW-1:0] term_bits;
  logic term_nonzero;
  logic [BitsW-1:0] term_total_bits;
  logic term_total_nonzero;

  always_comb begin
    group_bits = '0;
    for (int b = 0; b < PW; b++) begin
      if (folded3[b]) begin
        group_bits = BitsW'(b + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid3 && !meta3.residual) begin
      if (meta3.first || group_bits > term_bits) begin
        term_bits <= group_bits;
      end
      term_nonzero <= term_total_nonzero;
    end
  end

  // The end of a term is registered once more before it reaches the
  // records and the sequencer, which keeps the exponent checks off this path.
  assign term_total_bits = (meta3.first || group_bits > term_bits) ? group_bits : term_bits;
  assign term_total_nonzero = |nonzero3 || (!meta3.first && term_nonzero);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_event <= 1'b0;
    end else begin
      term_event <= valid3 && !meta3.residual && meta3.last;
    end
    term_event_buffer <= meta3.buffer;
    term_event_final <= meta3.final_term;
    term_event_bits <= term_total_bits;
    term_event_nonzero <= term_total_nonzero;
  end

  logic unused_meta;
  assign unused_meta = ^{meta_early, meta3};

endmodule
