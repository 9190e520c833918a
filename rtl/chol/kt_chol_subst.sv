// Scaling and overflow test of one row of M = L^-1.
module kt_chol_subst
  import kt_pkg::*;
  import kt_chol_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  kt_chol_tag_t                in_tag,
    input  kt_cacc_t     [   Lanes-1:0] in_acc,
    output logic                        m_wr_en,
    output logic         [CtxAddrW-1:0] m_wr_addr,
    output kt_cm26_t     [   Lanes-1:0] m_wr_data,
    output logic                        done_valid,
    output logic         [  CtxIdW-1:0] done_ctx,
    output logic                        done_fail
);

  localparam int FractionShift = 17;
  localparam int ProdW = SW + RW + 1;
  localparam int RowW = ProdW - 10;  // rounded by at least 12 bits, sign kept

  typedef logic signed [SW-1:0] sum_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [RowW-1:0] row_t;

  // STAGE 1 ROUND THE SUM
  sum_t [1:0] sum1[Lanes];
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
        sum1[lane][0] <= SW'(kt_rnd((AccW + 1)'(in_acc[lane].i), FractionShift));
        sum1[lane][1] <= SW'(kt_rnd((AccW + 1)'(in_acc[lane].q), FractionShift));
      end
      tag1 <= in_tag;
    end
  end

  // STAGE 2 TIMES r_i
  prod_t [1:0] prod2[Lanes];
  logic valid2;
  kt_chol_tag_t tag2;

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
          prod2[lane][part] <= sum1[lane][part] * $signed({1'b0, tag1.r});
        end
      end
      tag2 <= tag1;
    end
  end

  // STAGE 3 ROUND, NEGATE AND RANGE TEST
  row_t [1:0] row3[Lanes];
  logic [Lanes-1:0] over3;
  logic valid3;
  // The step tag travels whole and synthesis drops the fields this stage does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  kt_chol_tag_t tag3;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic over;
        over = 1'b0;
        for (int part = 0; part < 2; part++) begin
          row_t value;
          value = -RowW'(kt_rnd((AccW + 1)'(prod2[lane][part]), FractionShift - int'(tag2.k)));
          row3[lane][part] <= value;
          over = over || (value > RowW'(MMax)) || (value < -RowW'(MMax));
        end
        over3[lane] <= over && (IdxW'(lane) < tag2.index);
      end
      tag3 <= tag2;
    end
  end

  // STAGE 4 ASSEMBLE ROW i
  // M_ii = r_i 2^k_i sits on the diagonal and the entries right of it are zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_wr_en <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      m_wr_en <= valid3 && (over3 == '0);
      done_valid <= valid3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (IdxW'(lane) < tag3.index) begin
          m_wr_data[lane].i <= MW'(row3[lane][0]);
          m_wr_data[lane].q <= MW'(row3[lane][1]);
        end else if (IdxW'(lane) == tag3.index) begin
          m_wr_data[lane].i <= MW'(tag3.r) << tag3.k;
          m_wr_data[lane].q <= '0;
        end else begin
          m_wr_data[lane] <= '0;
        end
      end
      m_wr_addr <= {tag3.ctx, tag3.index};
      done_ctx  <= tag3.ctx;
      done_fail <= over3 != '0;
    end
  end

endmodule
