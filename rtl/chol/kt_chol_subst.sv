// Scaling and overflow test of one row of M = L^-1.
module kt_chol_subst
  import kt_chol_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input kt_chol_tag_t in_tag,
    input logic [Lanes-1:0][3:0][RkW-1:0] in_rk,  // in_tag.rk per lane, component and half of s
    input kt_cacc_t [Lanes-1:0] in_acc,
    output logic m_wr_en,
    output logic [CtxAddrW-1:0] m_wr_addr,
    output kt_cm26_t [Lanes-1:0] m_wr_data,
    output logic done_valid,
    output logic [CtxIdW-1:0] done_ctx,
    output logic done_fail
);

  localparam int FractionShift = 17;
  localparam int SumLowW = 16;  // s = sh 2^16 + sl, sl unsigned
  localparam int RkLowW = 12;  // r 2^k = rh 2^12 + rl, both unsigned
  localparam int PartW = SumLowW + RkLowW + 1;
  localparam int SumW = SW + RkW + 1;
  localparam int SplitW = SumLowW + RkLowW;  // carry-save words add in two parts at this bit
  localparam int HighW = SumW - SplitW;
  localparam int RowW = SumW - FractionShift;

  typedef logic signed [SW-1:0] sum_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic [SumW-1:0] word_t;
  typedef logic signed [RowW-1:0] row_t;

  typedef struct packed {
    part_t high_high;  // sh rh
    part_t high_low;   // sh rl
    part_t low_high;   // sl rh
    part_t low_low;    // sl rl
  } parts_t;

  function automatic word_t majority(input word_t a, input word_t b, input word_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // STAGE 1 PARTIAL PRODUCTS
  // The sum arrives negated and biased by 2^16 - 1, so that shifting it gives -s, and
  // M_ij = -rnd(s r_i, 17 - k_i) is (-s r_i 2^k_i + 2^16 - 1) / 2^17 rounded down.
  // Both s and r 2^k are split in two, so that every product is 16 x 12 bits at most and the
  // carry chain that synthesis builds for it stays short.
  parts_t part1[Lanes][2];
  logic valid1;
  kt_chol_tag_t tag1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        sum_t sum[2];
        logic [SumLowW-1:0] sum_low;
        logic signed [SW-SumLowW-1:0] sum_high;
        logic [RkLowW-1:0] rk_low[2];  // for sl and sh
        logic [RkW-RkLowW-1:0] rk_high[2];

        sum[0] = SW'(in_acc[lane].i >>> FractionShift);
        sum[1] = SW'(in_acc[lane].q >>> FractionShift);
        for (int part = 0; part < 2; part++) begin
          for (int half = 0; half < 2; half++) begin
            rk_low[half]  = in_rk[lane][2*part+half][RkLowW-1:0];
            rk_high[half] = in_rk[lane][2*part+half][RkW-1:RkLowW];
          end
          sum_low  = sum[part][SumLowW-1:0];
          sum_high = sum[part][SW-1:SumLowW];
          part1[lane][part].low_low   <= $signed({1'b0, sum_low}) * $signed({1'b0, rk_low[0]});
          part1[lane][part].low_high  <= $signed({1'b0, sum_low}) * $signed({1'b0, rk_high[0]});
          part1[lane][part].high_low  <= part_t'(sum_high) * $signed({1'b0, rk_low[1]});
          part1[lane][part].high_high <= part_t'(sum_high) * $signed({1'b0, rk_high[1]});
        end
      end
      tag1 <= in_tag;
    end
  end

  // STAGE 2 CARRY-SAVE SUM AND SPLIT ADD
  // The products sl rl and sh rh do not overlap, and neither do sh rl and the rounding bias, so
  // one row of full adders reduces the sum to two words. The words add in a low and a high part,
  // and the high part is formed for both values of the carry between them.
  logic [SplitW-FractionShift-1:0] low2[Lanes][2];  // bits 17 to 27 of the sum
  logic carry2[Lanes][2];
  logic [HighW-1:0] high2[Lanes][2][2];  // bits 28 up, without and with the carry
  logic valid2;
  // The step tag travels whole and synthesis drops the fields this stage does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  kt_chol_tag_t tag2;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          word_t first;
          word_t second;
          word_t third;
          word_t save_sum;
          word_t save_carry;
          logic [SplitW:0] low;

          first = {HighW'(part1[lane][part].high_high), SplitW'(part1[lane][part].low_low)};
          second = word_t'(part1[lane][part].low_high) << RkLowW;
          third = {
            (SumW - SumLowW)'(part1[lane][part].high_low), SumLowW'((1 << (FractionShift - 1)) - 1)
          };
          save_sum = first ^ second ^ third;
          save_carry = majority(first, second, third) << 1;

          low = (SplitW + 1)'(save_sum[SplitW-1:0]) + (SplitW + 1)'(save_carry[SplitW-1:0]);
          low2[lane][part] <= low[SplitW-1:FractionShift];
          carry2[lane][part] <= low[SplitW];
          high2[lane][part][0] <= save_sum[SumW-1:SplitW] + save_carry[SumW-1:SplitW];
          high2[lane][part][1] <= save_sum[SumW-1:SplitW] + save_carry[SumW-1:SplitW] + 1'b1;
        end
      end
      tag2 <= tag1;
    end
  end

  // STAGE 3 RANGE TEST AND ROW i
  // M_ii = r_i 2^k_i sits on the diagonal and the entries right of it are zero.
  row_t [1:0] row2[Lanes];
  logic [Lanes-1:0] over;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int part = 0; part < 2; part++) begin
        row2[lane][part] = {high2[lane][part][carry2[lane][part]], low2[lane][part]};
      end
      over[lane] = (IdxW'(lane) < tag2.index) &&
          (row2[lane][0] > RowW'(MMax) || row2[lane][0] < -RowW'(MMax) ||
           row2[lane][1] > RowW'(MMax) || row2[lane][1] < -RowW'(MMax));
    end
  end

  // A row out of range is written too, wrapped, since a later row or the diagonal of the same
  // attempt may already be issued and read it before the retry rewrites it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_wr_en <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      m_wr_en <= valid2;
      done_valid <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (IdxW'(lane) < tag2.index) begin
          m_wr_data[lane].i <= MW'(row2[lane][0]);
          m_wr_data[lane].q <= MW'(row2[lane][1]);
        end else if (IdxW'(lane) == tag2.index) begin
          m_wr_data[lane].i <= MW'(tag2.rk);
          m_wr_data[lane].q <= '0;
        end else begin
          m_wr_data[lane] <= '0;
        end
      end
      m_wr_addr <= {tag2.ctx, tag2.index};
      done_ctx  <= tag2.ctx;
      done_fail <= over != '0;
    end
  end

endmodule
