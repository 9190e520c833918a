// Pivot test, reciprocal square root and scaling of one column of L.
module kt_chol_factor
  import kt_pkg::*;
  import kt_chol_pkg::*;
#(
    parameter int Contexts = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    // the step tag arrives whole and the tail keeps the fields of a column
    /* verilator lint_off UNUSEDSIGNAL */
    input  kt_chol_tag_t                in_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kt_cacc_t     [   Lanes-1:0] in_acc,
    output logic                        l_wr_en,
    output logic         [CtxAddrW-1:0] l_wr_addr,
    output kt_cm18_t     [   Lanes-1:0] l_wr_data,
    output logic                        done_valid,
    output logic         [  CtxIdW-1:0] done_ctx,
    output logic                        done_fail,
    output logic         [    IdxW-1:0] done_index,
    output logic         [     RkW-1:0] done_rk
);

  localparam int FractionShift = 17;
  localparam int DW = AccW - FractionShift;
  localparam int ShiftedW = CW + 5;  // column times 2^k
  localparam int ColumnLowW = FractionShift;  // c 2^k = ch 2^17 + cl, cl unsigned
  localparam int RLowW = RW / 2;  // r = rh 2^9 + rl, both unsigned
  localparam int PartW = ColumnLowW + RLowW + 1;
  localparam int SumW = ShiftedW + RW + 1;
  localparam int SplitW = ColumnLowW + RLowW;  // carry-save words add in two parts at this bit
  localparam int HighW = SumW - SplitW;
  localparam int RoundedW = SumW - FractionShift;
  localparam int PivotMax = (1 << PivotW) - 1;
  localparam int MantMax = (1 << (KtMantW - 1)) - 1;
  localparam int LzcW = $clog2(PivotW + 1);
  localparam int SelW = (Contexts > 1) ? $clog2(Contexts) : 1;
  localparam int ContextSlots = 1 << SelW;

  typedef logic signed [CW-1:0] column_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [RoundedW-1:0] rounded_t;
  typedef logic [SumW-1:0] word_t;

  typedef struct packed {
    part_t high_high;  // ch rh
    part_t high_low;   // ch rl
    part_t low_high;   // cl rh
    part_t low_low;    // cl rl
  } parts_t;

  function automatic word_t majority(input word_t a, input word_t b, input word_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  typedef struct packed {
    logic [CtxIdW-1:0] ctx;
    logic [IdxW-1:0]   index;
    logic [4:0]        layers;
    logic [KW-1:0]     k;
    logic              fail;
  } pivot_tag_t;

  localparam int PivotTagW = $bits(pivot_tag_t);

  // STAGE 1 PIVOT TEST AND NORMALIZE
  // The sums carry the rounding bias, so rounding them by 2^17 only drops bits. A failed pivot
  // still passes through with a legal input to keep the pipeline uniform.
  // Smallest k with d 2^(1 + 2k) >= 2^16, from the bit count n of d: k = ceil((16 - n) / 2).
  // The column waits per context, times 2^k, while its pivot goes through the reciprocal square
  // root.
  logic signed [DW-1:0] pivot_sum;
  logic pivot_low;
  logic [PivotW-1:0] pivot;
  logic [LzcW-1:0] zeros;
  logic [LzcW-1:0] pivot_bits;
  logic [KW-1:0] shift_k;
  shifted_t [1:0] column[Contexts][Lanes];
  logic [RW-1:0] rsqrt_in;
  logic valid1;
  pivot_tag_t tag1;

  assign pivot_sum = DW'(in_acc[in_tag.index].i >>> FractionShift);
  assign pivot_low = pivot_sum < DW'(KtPivotMin);

  always_comb begin
    if (pivot_low) begin
      pivot = PivotW'(1 << (PivotW - 1));
    end else if (pivot_sum > DW'(PivotMax)) begin
      pivot = PivotW'(PivotMax);
    end else begin
      pivot = pivot_sum[PivotW-1:0];
    end
  end

  kt_lzc #(
      .WIDTH(PivotW)
  ) u_lzc (
      .in_data(pivot),
      .count  (zeros)
  );

  assign pivot_bits = LzcW'(PivotW) - zeros;
  assign shift_k = (pivot_bits >= LzcW'(16)) ? '0 : KW'((LzcW'(17) - pivot_bits) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rsqrt_in <= RW'(pivot) << (1 + 2 * shift_k);
      for (int lane = 0; lane < Lanes; lane++) begin
        column[in_tag.ctx[SelW-1:0]][lane][0] <=
            shifted_t'(column_t'(in_acc[lane].i >>> FractionShift)) <<< shift_k;
        column[in_tag.ctx[SelW-1:0]][lane][1] <=
            shifted_t'(column_t'(in_acc[lane].q >>> FractionShift)) <<< shift_k;
      end
      tag1.ctx <= in_tag.ctx;
      tag1.index <= in_tag.index;
      tag1.layers <= in_tag.layers;
      tag1.k <= shift_k;
      tag1.fail <= pivot_low;
    end
  end

  // STAGES 2 TO 7 RECIPROCAL SQUARE ROOT
  logic rsqrt_valid;
  logic [PivotTagW-1:0] rsqrt_tag_in;
  logic [PivotTagW-1:0] rsqrt_tag;
  logic [RW-1:0] rsqrt_out;
  pivot_tag_t tag7;

  kt_rsqrt #(
      .TAG_WIDTH(PivotTagW)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (valid1),
      .in_tag   (rsqrt_tag_in),
      .in_data  (rsqrt_in),
      .out_valid(rsqrt_valid),
      .out_tag  (rsqrt_tag),
      .out_data (rsqrt_out)
  );

  assign rsqrt_tag_in = tag1;
  assign tag7 = rsqrt_tag;

  // STAGE 8 OPERANDS
  // The root goes to 32 multiplier pairs, so every lane and component takes its own copy of it
  // first, and keep stops synthesis from merging the copies. The column of the step is read from
  // its context in the same stage.
  (* keep *) logic [RW-1:0] r8[Lanes][2];
  shifted_t [1:0] column_padded[ContextSlots][Lanes];  // zero past the last context
  shifted_t [1:0] column8[Lanes];
  logic valid8;
  pivot_tag_t tag8;
  logic [RkW-1:0] rk8;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid8 <= 1'b0;
    end else begin
      valid8 <= rsqrt_valid;
    end
  end

  always_comb begin
    for (int slot = 0; slot < ContextSlots; slot++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        column_padded[slot][lane] = '0;
      end
    end
    for (int c = 0; c < Contexts; c++) begin
      column_padded[c] = column[c];
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          r8[lane][part] <= rsqrt_out;
        end
      end
      column8 <= column_padded[tag7.ctx[SelW-1:0]];
      tag8 <= tag7;
      rk8 <= RkW'(rsqrt_out) << tag7.k;
    end
  end

  // STAGE 9 PARTIAL PRODUCTS
  // L_ij = sat(rnd(c r, 17 - k)) is formed as (c 2^k r + 2^16) / 2^17. Both c 2^k and r are
  // split in two, so that every product is 17 x 9 bits at most and the carry chain that
  // synthesis builds for it stays short.
  parts_t part9[Lanes][2];
  logic valid9;
  pivot_tag_t tag9;
  logic [RkW-1:0] rk9;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid9 <= 1'b0;
    end else begin
      valid9 <= valid8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid8) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          logic [ColumnLowW-1:0] column_low;
          logic signed [ShiftedW-ColumnLowW-1:0] column_high;
          logic [RLowW-1:0] r_low;
          logic [RW-RLowW-1:0] r_high;

          column_low = column8[lane][part][ColumnLowW-1:0];
          column_high = column8[lane][part][ShiftedW-1:ColumnLowW];
          r_low = r8[lane][part][RLowW-1:0];
          r_high = r8[lane][part][RW-1:RLowW];
          part9[lane][part].low_low   <= $signed({1'b0, column_low}) * $signed({1'b0, r_low});
          part9[lane][part].low_high  <= $signed({1'b0, column_low}) * $signed({1'b0, r_high});
          part9[lane][part].high_low  <= part_t'(column_high) * $signed({1'b0, r_low});
          part9[lane][part].high_high <= part_t'(column_high) * $signed({1'b0, r_high});
        end
      end
      tag9 <= tag8;
      rk9  <= rk8;
    end
  end

  // STAGE 10 CARRY-SAVE SUM AND SPLIT ADD
  // The products cl rl and ch rh do not overlap, and neither do ch rl and the rounding bias, so
  // one row of full adders reduces the sum to two words. The words add in a low and a high part,
  // and the high part is formed for both values of the carry between them.
  logic [SplitW-FractionShift-1:0] low10[Lanes][2];  // bits 17 to 25 of the sum
  logic carry10[Lanes][2];
  logic [HighW-1:0] high10[Lanes][2][2];  // bits 26 up, without and with the carry
  logic valid10;
  // k is already folded into the products
  /* verilator lint_off UNUSEDSIGNAL */
  pivot_tag_t tag10;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RkW-1:0] rk10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid10 <= 1'b0;
    end else begin
      valid10 <= valid9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid9) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          word_t first;
          word_t second;
          word_t third;
          word_t save_sum;
          word_t save_carry;
          logic [SplitW:0] low;

          first = {HighW'(part9[lane][part].high_high), SplitW'(part9[lane][part].low_low)};
          second = word_t'(part9[lane][part].low_high) << RLowW;
          third = {
            (SumW - ColumnLowW)'(part9[lane][part].high_low), ColumnLowW'(1 << (FractionShift - 1))
          };
          save_sum = first ^ second ^ third;
          save_carry = majority(first, second, third) << 1;

          low = (SplitW + 1)'(save_sum[SplitW-1:0]) + (SplitW + 1)'(save_carry[SplitW-1:0]);
          low10[lane][part] <= low[SplitW-1:FractionShift];
          carry10[lane][part] <= low[SplitW];
          high10[lane][part][0] <= save_sum[SumW-1:SplitW] + save_carry[SumW-1:SplitW];
          high10[lane][part][1] <= save_sum[SumW-1:SplitW] + save_carry[SumW-1:SplitW] + 1'b1;
        end
      end
      tag10 <= tag9;
      rk10  <= rk9;
    end
  end

  // STAGE 11 SATURATE
  // Only rows below the diagonal are kept, since the diagonal of L is never stored.
  function automatic logic signed [KtMantW-1:0] saturate(input rounded_t value);
    if (value > RoundedW'(MantMax)) begin
      return KtMantW'(MantMax);
    end else if (value < -RoundedW'(MantMax)) begin
      return -KtMantW'(MantMax);
    end
    return KtMantW'(value);
  endfunction

  rounded_t [1:0] rounded10[Lanes];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int part = 0; part < 2; part++) begin
        rounded10[lane][part] = {high10[lane][part][carry10[lane][part]], low10[lane][part]};
      end
    end
  end

  // A failed column is written too. The next column of its attempt may already be issued and
  // reads this word last, so it must hold a known value until the retry rewrites it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l_wr_en <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      l_wr_en <= valid10;
      done_valid <= valid10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid10) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (IdxW'(lane) > tag10.index && 5'(lane) < tag10.layers) begin
          l_wr_data[lane].i <= saturate(rounded10[lane][0]);
          l_wr_data[lane].q <= saturate(rounded10[lane][1]);
        end else begin
          l_wr_data[lane] <= '0;
        end
      end
      l_wr_addr <= {tag10.ctx, tag10.index};
      done_ctx <= tag10.ctx;
      done_fail <= tag10.fail;
      done_index <= tag10.index;
      done_rk <= rk10;
    end
  end

endmodule
