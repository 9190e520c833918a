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
    output logic         [      RW-1:0] done_r,
    output logic         [      KW-1:0] done_k
);

  localparam int FractionShift = 17;
  localparam int DW = AccW + 1 - FractionShift;
  localparam int ProdW = CW + RW + 1;
  localparam int PivotMax = (1 << PivotW) - 1;
  localparam int MantMax = (1 << (KtMantW - 1)) - 1;
  localparam int LzcW = $clog2(PivotW + 1);
  localparam int SelW = (Contexts > 1) ? $clog2(Contexts) : 1;

  typedef logic signed [CW-1:0] column_t;
  typedef logic signed [ProdW-1:0] prod_t;

  typedef struct packed {
    logic [CtxIdW-1:0] ctx;
    logic [IdxW-1:0]   index;
    logic [4:0]        layers;
    logic [KW-1:0]     k;
    logic              fail;
  } pivot_tag_t;

  localparam int PivotTagW = $bits(pivot_tag_t);

  // STAGE 1 ROUND THE COLUMN
  // The rounded column waits per context while its pivot goes through the reciprocal square root.
  column_t [1:0] column[Contexts][Lanes];
  logic signed [DW-1:0] pivot1;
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
        column[in_tag.ctx[SelW-1:0]][lane][0] <= CW'(kt_rnd(
            (AccW + 1)'(in_acc[lane].i), FractionShift
        ));
        column[in_tag.ctx[SelW-1:0]][lane][1] <= CW'(kt_rnd(
            (AccW + 1)'(in_acc[lane].q), FractionShift
        ));
      end
      pivot1 <= DW'(kt_rnd((AccW + 1)'(in_acc[in_tag.index].i), FractionShift));
      tag1   <= in_tag;
    end
  end

  // STAGE 2 PIVOT TEST AND CLAMP
  logic [PivotW-1:0] pivot2;
  logic fail2;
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

  // A failed pivot still passes through with a legal input to keep the pipeline uniform.
  always_ff @(posedge clk) begin
    if (valid1) begin
      fail2 <= pivot1 < DW'(KtPivotMin);
      if (pivot1 < DW'(KtPivotMin)) begin
        pivot2 <= PivotW'(1 << (PivotW - 1));
      end else if (pivot1 > DW'(PivotMax)) begin
        pivot2 <= PivotW'(PivotMax);
      end else begin
        pivot2 <= pivot1[PivotW-1:0];
      end
      tag2 <= tag1;
    end
  end

  // STAGE 3 NORMALIZE
  // Smallest k with d 2^(1 + 2k) >= 2^16, from the bit count n of d: k = ceil((16 - n) / 2).
  logic [LzcW-1:0] zeros;
  logic [LzcW-1:0] pivot_bits;
  logic [KW-1:0] shift_k;
  logic [RW-1:0] rsqrt_in;
  logic valid3;
  pivot_tag_t tag3;

  kt_lzc #(
      .WIDTH(PivotW)
  ) u_lzc (
      .in_data(pivot2),
      .count  (zeros)
  );

  assign pivot_bits = LzcW'(PivotW) - zeros;
  assign shift_k = (pivot_bits >= LzcW'(16)) ? '0 : KW'((LzcW'(17) - pivot_bits) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2) begin
      rsqrt_in <= RW'(pivot2) << (1 + 2 * shift_k);
      tag3.ctx <= tag2.ctx;
      tag3.index <= tag2.index;
      tag3.layers <= tag2.layers;
      tag3.k <= shift_k;
      tag3.fail <= fail2;
    end
  end

  // STAGES 4 TO 9 RECIPROCAL SQUARE ROOT
  logic rsqrt_valid;
  logic [PivotTagW-1:0] rsqrt_tag_in;
  logic [PivotTagW-1:0] rsqrt_tag;
  logic [RW-1:0] rsqrt_out;
  pivot_tag_t tag9;

  kt_rsqrt #(
      .TAG_WIDTH(PivotTagW)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (valid3),
      .in_tag   (rsqrt_tag_in),
      .in_data  (rsqrt_in),
      .out_valid(rsqrt_valid),
      .out_tag  (rsqrt_tag),
      .out_data (rsqrt_out)
  );

  assign rsqrt_tag_in = tag3;
  assign tag9 = rsqrt_tag;

  // STAGE 10 SCALE
  prod_t [1:0] scaled[Lanes];
  logic valid10;
  pivot_tag_t tag10;
  logic [RW-1:0] r10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid10 <= 1'b0;
    end else begin
      valid10 <= rsqrt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part = 0; part < 2; part++) begin
          scaled[lane][part] <= column[tag9.ctx[SelW-1:0]][lane][part] * $signed({1'b0, rsqrt_out});
        end
      end
      tag10 <= tag9;
      r10   <= rsqrt_out;
    end
  end

  // STAGE 11 ROUND AND SATURATE
  // Only rows below the diagonal are kept, since the diagonal of L is never stored.
  function automatic logic signed [KtMantW-1:0] scale_round(input prod_t value,
                                                            input logic [KW-1:0] k);
    logic signed [AccW:0] rounded;
    rounded = kt_rnd((AccW + 1)'(value), FractionShift - int'(k));
    if (rounded > (AccW + 1)'(MantMax)) begin
      return KtMantW'(MantMax);
    end else if (rounded < -(AccW + 1)'(MantMax)) begin
      return -KtMantW'(MantMax);
    end
    return KtMantW'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l_wr_en <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      l_wr_en <= valid10 && !tag10.fail;
      done_valid <= valid10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid10) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (IdxW'(lane) > tag10.index && 5'(lane) < tag10.layers) begin
          l_wr_data[lane].i <= scale_round(scaled[lane][0], tag10.k);
          l_wr_data[lane].q <= scale_round(scaled[lane][1], tag10.k);
        end else begin
          l_wr_data[lane] <= '0;
        end
      end
      l_wr_addr <= {tag10.ctx, tag10.index};
      done_ctx <= tag10.ctx;
      done_fail <= tag10.fail;
      done_index <= tag10.index;
      done_r <= r10;
      done_k <= tag10.k;
    end
  end

endmodule
