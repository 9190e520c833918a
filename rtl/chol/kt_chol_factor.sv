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
    input  kt_chol_tag_t                in_tag,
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

  // STAGE 1 PIVOT TEST AND CLAMP
  // The sums carry the rounding bias, so rounding them by 2^17 only drops bits.
  column_t [1:0] column1[Lanes];
  logic [PivotW-1:0] pivot1;
  logic fail1;
  logic valid1;
  // The step tag travels whole and synthesis drops the fields this stage does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  kt_chol_tag_t tag1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= in_valid;
    end
  end

  // A failed pivot still passes through with a legal input to keep the pipeline uniform.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      logic signed [DW-1:0] pivot;
      pivot = DW'(in_acc[in_tag.index].i >>> FractionShift);
      fail1 <= pivot < DW'(KtPivotMin);
      if (pivot < DW'(KtPivotMin)) begin
        pivot1 <= PivotW'(1 << (PivotW - 1));
      end else if (pivot > DW'(PivotMax)) begin
        pivot1 <= PivotW'(PivotMax);
      end else begin
        pivot1 <= pivot[PivotW-1:0];
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        column1[lane][0] <= CW'(in_acc[lane].i >>> FractionShift);
        column1[lane][1] <= CW'(in_acc[lane].q >>> FractionShift);
      end
      tag1 <= in_tag;
    end
  end

  // STAGE 2 NORMALIZE
  // Smallest k with d 2^(1 + 2k) >= 2^16, from the bit count n of d: k = ceil((16 - n) / 2).
  // The column waits per context, times 2^k, while its pivot goes through the reciprocal square
  // root.
  shifted_t [1:0] column[Contexts][Lanes];
  logic [LzcW-1:0] zeros;
  logic [LzcW-1:0] pivot_bits;
  logic [KW-1:0] shift_k;
  logic [RW-1:0] rsqrt_in;
  logic valid2;
  pivot_tag_t tag2;

  kt_lzc #(
      .WIDTH(PivotW)
  ) u_lzc (
      .in_data(pivot1),
      .count  (zeros)
  );

  assign pivot_bits = LzcW'(PivotW) - zeros;
  assign shift_k = (pivot_bits >= LzcW'(16)) ? '0 : KW'((LzcW'(17) - pivot_bits) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1) begin
      rsqrt_in <= RW'(pivot1) << (1 + 2 * shift_k);
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          column[tag1.ctx[SelW-1:0]][lane][part] <= shifted_t'(column1[lane][part]) <<< shift_k;
        end
      end
      tag2.ctx <= tag1.ctx;
      tag2.index <= tag1.index;
      tag2.layers <= tag1.layers;
      tag2.k <= shift_k;
      tag2.fail <= fail1;
    end
  end

  // STAGES 3 TO 8 RECIPROCAL SQUARE ROOT
  logic rsqrt_valid;
  logic [PivotTagW-1:0] rsqrt_tag_in;
  logic [PivotTagW-1:0] rsqrt_tag;
  logic [RW-1:0] rsqrt_out;
  pivot_tag_t tag8;

  kt_rsqrt #(
      .TAG_WIDTH(PivotTagW)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (valid2),
      .in_tag   (rsqrt_tag_in),
      .in_data  (rsqrt_in),
      .out_valid(rsqrt_valid),
      .out_tag  (rsqrt_tag),
      .out_data (rsqrt_out)
  );

  assign rsqrt_tag_in = tag2;
  assign tag8 = rsqrt_tag;

  // STAGE 9 OPERANDS
  // The root goes to 32 multiplier pairs, so every lane and component takes its own copy of it
  // first, and keep stops synthesis from merging the copies. The column of the step is read from
  // its context in the same stage.
  (* keep *) logic [RW-1:0] r9[Lanes][2];
  shifted_t [1:0] column9[Lanes];
  logic valid9;
  pivot_tag_t tag9;
  logic [RkW-1:0] rk9;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid9 <= 1'b0;
    end else begin
      valid9 <= rsqrt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          r9[lane][part] <= rsqrt_out;
        end
      end
      column9 <= column[tag8.ctx[SelW-1:0]];
      tag9 <= tag8;
      rk9 <= RkW'(rsqrt_out) << tag8.k;
    end
  end

  // STAGE 10 PARTIAL PRODUCTS
  // L_ij = sat(rnd(c r, 17 - k)) is formed as (c 2^k r + 2^16) / 2^17. Both c 2^k and r are
  // split in two, so that every product is 17 x 9 bits at most and the carry chain that
  // synthesis builds for it stays short.
  parts_t part10[Lanes][2];
  logic valid10;
  pivot_tag_t tag10;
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
          logic [ColumnLowW-1:0] column_low;
          logic signed [ShiftedW-ColumnLowW-1:0] column_high;
          logic [RLowW-1:0] r_low;
          logic [RW-RLowW-1:0] r_high;

          column_low = column9[lane][part][ColumnLowW-1:0];
          column_high = column9[lane][part][ShiftedW-1:ColumnLowW];
          r_low = r9[lane][part][RLowW-1:0];
          r_high = r9[lane][part][RW-1:RLowW];
          part10[lane][part].low_low   <= $signed({1'b0, column_low}) * $signed({1'b0, r_low});
          part10[lane][part].low_high  <= $signed({1'b0, column_low}) * $signed({1'b0, r_high});
          part10[lane][part].high_low  <= part_t'(column_high) * $signed({1'b0, r_low});
          part10[lane][part].high_high <= part_t'(column_high) * $signed({1'b0, r_high});
        end
      end
      tag10 <= tag9;
      rk10  <= rk9;
    end
  end

  // STAGE 11 CARRY-SAVE SUM AND SPLIT ADD
  // The products cl rl and ch rh do not overlap, and neither do ch rl and the rounding bias, so
  // one row of full adders reduces the sum to two words. The words add in a low and a high part,
  // and the high part is formed for both values of the carry between them.
  logic [SplitW-FractionShift-1:0] low11[Lanes][2];  // bits 17 to 25 of the sum
  logic carry11[Lanes][2];
  logic [HighW-1:0] high11[Lanes][2][2];  // bits 26 up, without and with the carry
  logic valid11;
  // k is already folded into the products
  /* verilator lint_off UNUSEDSIGNAL */
  pivot_tag_t tag11;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RkW-1:0] rk11;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid11 <= 1'b0;
    end else begin
      valid11 <= valid10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid10) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          word_t first;
          word_t second;
          word_t third;
          word_t save_sum;
          word_t save_carry;
          logic [SplitW:0] low;

          first = {HighW'(part10[lane][part].high_high), SplitW'(part10[lane][part].low_low)};
          second = word_t'(part10[lane][part].low_high) << RLowW;
          third = {
            (SumW - ColumnLowW)'(part10[lane][part].high_low), ColumnLowW'(1 << (FractionShift - 1))
          };
          save_sum = first ^ second ^ third;
          save_carry = majority(first, second, third) << 1;

          low = (SplitW + 1)'(save_sum[SplitW-1:0]) + (SplitW + 1)'(save_carry[SplitW-1:0]);
          low11[lane][part] <= low[SplitW-1:FractionShift];
          carry11[lane][part] <= low[SplitW];
          high11[lane][part][0] <= save_sum[SumW-1:SplitW] + save_carry[SumW-1:SplitW];
          high11[lane][part][1] <= save_sum[SumW-1:SplitW] + save_carry[SumW-1:SplitW] + 1'b1;
        end
      end
      tag11 <= tag10;
      rk11  <= rk10;
    end
  end

  // STAGE 12 SATURATE
  // Only rows below the diagonal are kept, since the diagonal of L is never stored.
  function automatic logic signed [KtMantW-1:0] saturate(input rounded_t value);
    if (value > RoundedW'(MantMax)) begin
      return KtMantW'(MantMax);
    end else if (value < -RoundedW'(MantMax)) begin
      return -KtMantW'(MantMax);
    end
    return KtMantW'(value);
  endfunction

  rounded_t [1:0] rounded11[Lanes];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int part = 0; part < 2; part++) begin
        rounded11[lane][part] = {high11[lane][part][carry11[lane][part]], low11[lane][part]};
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
      l_wr_en <= valid11;
      done_valid <= valid11;
    end
  end

  always_ff @(posedge clk) begin
    if (valid11) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (IdxW'(lane) > tag11.index && 5'(lane) < tag11.layers) begin
          l_wr_data[lane].i <= saturate(rounded11[lane][0]);
          l_wr_data[lane].q <= saturate(rounded11[lane][1]);
        end else begin
          l_wr_data[lane] <= '0;
        end
      end
      l_wr_addr <= {tag11.ctx, tag11.index};
      done_ctx <= tag11.ctx;
      done_fail <= tag11.fail;
      done_index <= tag11.index;
      done_rk <= rk11;
    end
  end

endmodule
