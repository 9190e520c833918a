// Output buffer of the IDFT: natural-order readout with the 1/sqrt(M) normalization.
module kt_idft_out
  import kt_pkg::*;
  import kt_idft_pkg::*;
  import kt_idft_tables_pkg::*;
#(
    parameter  int Depth = 8,
    localparam int CreditW = $clog2(Depth + 1)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           in_valid,
    output logic           in_ready,
    input  kt_idft_token_t in_token,
    kt_idft_if.src         out,
    output logic           busy
);

  localparam int Banks = 2;
  localparam int ShiftW = 6;
  localparam int ShiftMax = KtIdftMantW + KtIdftNormW;  // the product is below 2^(ShiftMax-1), so larger shifts give zero
  localparam int ProductW = KtIdftMantW + KtIdftNormW + 1;
  localparam int ResultMax = (1 << (KtXW - 1)) - 1;

  typedef logic signed [ProductW-1:0] product_t;

  typedef struct packed {
    logic [KtTagW-1:0]  tag;
    logic [KtRbW-1:0]   rb_count;
    logic               last;
  } side_t;

  typedef struct packed {
    side_t                  side;
    logic signed [KtXW-1:0] re;
    logic signed [KtXW-1:0] im;
  } result_t;

  function automatic logic [ShiftW-1:0] out_shift(logic [KtIdftNormShiftW-1:0] norm_shift,
                                                  logic signed [KtIdftExpW-1:0] exponent);
    logic signed [KtIdftExpW+1:0] shift;
    shift = (KtIdftExpW + 2)'(16) + (KtIdftExpW + 2)'(norm_shift) - (KtIdftExpW + 2)'(exponent);
    if (shift > (KtIdftExpW + 2)'(ShiftMax)) begin
      return ShiftW'(ShiftMax);
    end
    return ShiftW'(shift);
  endfunction

  function automatic logic signed [KtXW-1:0] saturate(product_t value);
    if (value > product_t'(ResultMax)) begin
      return KtXW'(ResultMax);
    end
    if (value < -product_t'(ResultMax)) begin
      return -KtXW'(ResultMax);
    end
    return KtXW'(value);
  endfunction

  // WRITE SIDE
  logic                          write;
  logic                          wr_bank;
  logic                          wr_first;
  logic [Banks-1:0]              bank_full;
  // Only the length, normalization and N_RB of the entry are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  kt_idft_length_t               wr_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KtIdftAddrW-1:0]        bank_length[Banks];
  logic [KtIdftNormW-1:0]        bank_norm  [Banks];
  logic [ShiftW-1:0]             bank_shift [Banks];
  logic [KtRbW-1:0]              bank_rb    [Banks];
  logic [KtTagW-1:0]             bank_tag   [Banks];

  assign in_ready = !bank_full[wr_bank];
  assign write = in_valid && in_ready;
  assign wr_entry = kt_idft_length(in_token.index);

  // READ SIDE
  logic                          rd_bank;
  logic [KtIdftAddrW-1:0]        rd_addr;
  logic                          issue;
  logic                          frame_end;
  logic                          pop;
  logic [CreditW-1:0]            credit_used;

  assign frame_end = rd_addr == bank_length[rd_bank] - 1'b1;
  assign issue = bank_full[rd_bank] && (credit_used < CreditW'(Depth));

  // BANK STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_bank <= 1'b0;
      wr_first <= 1'b1;
      bank_full <= '0;
      rd_bank <= 1'b0;
      rd_addr <= '0;
    end else begin
      if (write) begin
        wr_first <= in_token.last;
        if (in_token.last) begin
          bank_full[wr_bank] <= 1'b1;
          wr_bank <= !wr_bank;
        end
      end
      if (issue) begin
        rd_addr <= frame_end ? '0 : rd_addr + 1'b1;
        if (frame_end) begin
          bank_full[rd_bank] <= 1'b0;
          rd_bank <= !rd_bank;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write && in_token.last) begin
      bank_length[wr_bank] <= wr_entry.length;
      bank_norm[wr_bank] <= wr_entry.norm;
      bank_shift[wr_bank] <= out_shift(wr_entry.norm_shift, in_token.exponent);
      bank_rb[wr_bank] <= wr_entry.rb_count;
      bank_tag[wr_bank] <= in_token.tag;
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

  // NORMALIZATION
  logic                          valid_1;
  logic                          valid_2;
  logic                          valid_3;
  logic                          valid_4;
  logic                          valid_5;
  (* keep *) logic               read_bank_re;  // bank select of the real part
  (* keep *) logic               read_bank_im;
  side_t                         side_1;
  side_t                         side_2;
  side_t                         side_3;
  side_t                         side_4;
  logic [KtIdftNormW-1:0]        norm_1;
  (* keep *) logic [KtIdftNormW-1:0] norm_re_2;
  (* keep *) logic [KtIdftNormW-1:0] norm_im_2;
  logic signed [KtIdftMantW-1:0] value_re_2;
  logic signed [KtIdftMantW-1:0] value_im_2;
  logic [ShiftW-1:0]             shift_1;
  logic [ShiftW-1:0]             shift_2;
  logic [ShiftW-1:0]             shift_3;
  logic [ShiftW-1:0]             shift_4;
  product_t                      product_re_3;
  product_t                      product_im_3;
  product_t                      biased_re_4;
  product_t                      biased_im_4;
  result_t                       result_5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
      valid_5 <= 1'b0;
    end else begin
      valid_1 <= issue;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
      valid_5 <= valid_4;
    end
  end

  // The bank output is registered before the products, because the row select
  // of the RAM tiling, the word unpacking and the bank select left no time for
  // the multiplier. The real and imaginary parts read their own kept copies of
  // the bank select and the norm, so that neither register drives both.
  always_ff @(posedge clk) begin
    read_bank_re <= rd_bank;
    read_bank_im <= rd_bank;
    side_1 <= '{tag: bank_tag[rd_bank], rb_count: bank_rb[rd_bank], last: frame_end};
    norm_1 <= bank_norm[rd_bank];
    shift_1 <= bank_shift[rd_bank];

    value_re_2 <= bank_rdata[read_bank_re].re;
    value_im_2 <= bank_rdata[read_bank_im].im;
    norm_re_2 <= norm_1;
    norm_im_2 <= norm_1;
    side_2 <= side_1;
    shift_2 <= shift_1;

    product_re_3 <= value_re_2 * $signed({1'b0, norm_re_2});
    product_im_3 <= value_im_2 * $signed({1'b0, norm_im_2});
    side_3 <= side_2;
    shift_3 <= shift_2;

    biased_re_4 <= product_re_3 + (product_t'(1) <<< (shift_3 - 1'b1));
    biased_im_4 <= product_im_3 + (product_t'(1) <<< (shift_3 - 1'b1));
    side_4 <= side_3;
    shift_4 <= shift_3;

    result_5.re <= saturate(biased_re_4 >>> shift_4);
    result_5.im <= saturate(biased_im_4 >>> shift_4);
    result_5.side <= side_4;
  end

  // OUTPUT FIFO
  logic    fifo_ready;
  result_t fifo_data;
  logic [CreditW-1:0] fifo_count;

  kt_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_5),
      .in_ready (fifo_ready),
      .in_data  (result_5),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  assign out.tag = fifo_data.side.tag;
  assign out.rb_count = fifo_data.side.rb_count;
  assign out.last = fifo_data.side.last;
  assign out.re = fifo_data.re;
  assign out.im = fifo_data.im;

  assign pop = out.valid && out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_used <= '0;
    end else if (issue != pop) begin
      credit_used <= issue ? credit_used + 1'b1 : credit_used - 1'b1;
    end
  end

  assign busy = (bank_full != '0) || !wr_first || (credit_used != '0);

endmodule
