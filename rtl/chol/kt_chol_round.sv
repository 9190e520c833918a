// Shared exponent of the explicit inverse and rounding of its rows to X.
module kt_chol_round
  import kt_pkg::*;
  import kt_chol_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  kt_chol_tag_t                in_tag,
    input  kt_cacc_t     [   Lanes-1:0] in_acc,
    output logic                        exp_valid,
    output logic         [  CtxIdW-1:0] exp_ctx,
    output logic         [     SxW-1:0] exp_sx,
    output logic                        x_wr_en,
    output logic         [CtxAddrW-1:0] x_wr_addr,
    output kt_cm18_t     [   Lanes-1:0] x_wr_data,
    output logic                        row_valid,
    output logic         [  CtxIdW-1:0] row_ctx,
    output logic                        row_last
);

  localparam int MantMax = (1 << (KtMantW - 1)) - 1;
  localparam int LzcW = $clog2(AccW + 1);

  localparam int MinShift = 18;  // sx is at least 18
  localparam int ShiftedW = AccW - MinShift;

  typedef logic signed [ShiftedW-1:0] shifted_t;

  // DIAGONAL
  // P = M^H M is a Gram matrix, so |Re P_ij| and |Im P_ij| never exceed max(P_ii, P_jj) and the
  // largest bit count over the whole triangle is the one of the largest diagonal entry.
  logic diag_valid;
  logic [CtxIdW-1:0] diag_ctx;
  logic [AccW-1:0] diag_bits;
  logic [LzcW-1:0] diag_zeros;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_valid <= 1'b0;
    end else begin
      diag_valid <= in_valid && in_tag.step == KT_STEP_DIAG;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_tag.step == KT_STEP_DIAG) begin
      logic [AccW-1:0] merged;
      merged = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (5'(lane) < in_tag.layers) begin
          merged = merged | in_acc[lane].i;
        end
      end
      diag_bits <= merged;
      diag_ctx  <= in_tag.ctx;
    end
  end

  kt_lzc #(
      .WIDTH(AccW)
  ) u_lzc (
      .in_data(diag_bits),
      .count  (diag_zeros)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_valid <= 1'b0;
    end else begin
      exp_valid <= diag_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (diag_valid) begin
      exp_ctx <= diag_ctx;
      exp_sx  <= SxW'(LzcW'(AccW) - diag_zeros - LzcW'(17));
    end
  end

  // ROW STAGE 1 SHIFT
  // The sums carry half of 2^sx, less one left of the diagonal, where the entries are
  // P_ij = conj(P_ji). Shifting the imaginary part there equals conjugating before and after
  // rounding, so that X_ij is exactly conj(X_ji).
  shifted_t [1:0] shifted[Lanes];
  logic row_valid1;
  // The step tag travels whole and synthesis drops the fields this stage does not use.
  /* verilator lint_off UNUSEDSIGNAL */
  kt_chol_tag_t row_tag1;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid1 <= 1'b0;
    end else begin
      row_valid1 <= in_valid && in_tag.step == KT_STEP_PROD;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_tag.step == KT_STEP_PROD) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        shifted[lane][0] <= ShiftedW'(in_acc[lane].i >>> in_tag.sx);
        shifted[lane][1] <= ShiftedW'(in_acc[lane].q >>> in_tag.sx);
      end
      row_tag1 <= in_tag;
    end
  end

  // ROW STAGE 2 SATURATE
  function automatic logic signed [KtMantW-1:0] saturate(input shifted_t value);
    if (value > ShiftedW'(MantMax)) begin
      return KtMantW'(MantMax);
    end else if (value < -ShiftedW'(MantMax)) begin
      return -KtMantW'(MantMax);
    end
    return KtMantW'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_wr_en   <= 1'b0;
      row_valid <= 1'b0;
    end else begin
      x_wr_en   <= row_valid1;
      row_valid <= row_valid1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid1) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (5'(lane) < row_tag1.layers) begin
          x_wr_data[lane].i <= saturate(shifted[lane][0]);
          x_wr_data[lane].q <= saturate(shifted[lane][1]);
        end else begin
          x_wr_data[lane] <= '0;
        end
      end
      x_wr_addr <= {row_tag1.ctx, row_tag1.index};
      row_ctx   <= row_tag1.ctx;
      row_last  <= 5'(row_tag1.index) == row_tag1.layers - 5'd1;
    end
  end

endmodule
