// Scaling and overflow test of one row of M = L^-1.
module kt_chol_subst
  import kt_chol_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  kt_chol_tag_t                         in_tag,
    input  logic         [   Lanes-1:0][RkW-1:0] in_rk,       // in_tag.rk, one copy per lane
    input  kt_cacc_t     [   Lanes-1:0]          in_acc,
    output logic                                 m_wr_en,
    output logic         [CtxAddrW-1:0]          m_wr_addr,
    output kt_cm26_t     [   Lanes-1:0]          m_wr_data,
    output logic                                 done_valid,
    output logic         [  CtxIdW-1:0]          done_ctx,
    output logic                                 done_fail
);

  localparam int FractionShift = 17;
  localparam int SliceW = 8;  // r 2^k in three slices, the lower two unsigned
  localparam int PartW = SW + SliceW + 1;
  localparam int SumW = SW + RkW + 1;
  localparam int RowW = SumW - FractionShift;

  typedef logic signed [SW-1:0] sum_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [SumW-1:0] wide_t;
  typedef logic signed [RowW-1:0] row_t;

  // STAGE 1 PARTIAL PRODUCTS
  // The sum arrives negated and biased by 2^16 - 1, so that shifting it gives -s, and
  // M_ij = -rnd(s r_i, 17 - k_i) is (-s r_i 2^k_i + 2^16 - 1) / 2^17 rounded down.
  // A 31 x 13 product is too slow for one stage at the slow corner, so r 2^k is split into
  // slices of 8 bits.
  part_t [2:0] part1[Lanes][2];  // slice 0 to 2 of r 2^k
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
        sum[0] = SW'(in_acc[lane].i >>> FractionShift);
        sum[1] = SW'(in_acc[lane].q >>> FractionShift);
        for (int part = 0; part < 2; part++) begin
          part1[lane][part][0] <= sum[part] * $signed({1'b0, in_rk[lane][SliceW-1:0]});
          part1[lane][part][1] <= sum[part] * $signed({1'b0, in_rk[lane][2*SliceW-1:SliceW]});
          part1[lane][part][2] <= sum[part] * $signed({1'b0, in_rk[lane][RkW-1:2*SliceW]});
        end
      end
      tag1 <= in_tag;
    end
  end

  // STAGE 2 SUM AND ROUND
  row_t [1:0] row2[Lanes];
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
          wide_t sum;
          sum = ((wide_t'(part1[lane][part][2]) <<< (2 * SliceW)) +
                 (wide_t'(part1[lane][part][1]) <<< SliceW)) +
              (wide_t'(part1[lane][part][0]) + wide_t'((1 << (FractionShift - 1)) - 1));
          row2[lane][part] <= RowW'(sum >>> FractionShift);
        end
      end
      tag2 <= tag1;
    end
  end

  // STAGE 3 RANGE TEST AND ROW i
  // M_ii = r_i 2^k_i sits on the diagonal and the entries right of it are zero.
  logic [Lanes-1:0] over;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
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
