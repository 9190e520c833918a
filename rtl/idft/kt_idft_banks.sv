// Ping-pong pair of single-port frame buffers, one bank written while the other is read.
module kt_idft_banks
  import kt_idft_pkg::*;
(
    input  logic                   clk,
    input  logic                   write,
    input  logic                   wr_bank,
    input  logic [KtIdftAddrW-1:0] wr_addr,
    input  kt_idft_cplx_t          wr_value,
    input  logic                   read,
    input  logic                   rd_bank,
    input  logic [KtIdftAddrW-1:0] rd_addr,
    output kt_idft_cplx_t          rd_data  [2]
);

  localparam int StoreTopW = KtIdftMantW - KtIdftStoreW + 1;

  // WORD PACKING
  logic [StoreTopW-1:0] top_re;
  logic [StoreTopW-1:0] top_im;
  kt_idft_word_t        wr_word;

  assign top_re = wr_value.re[KtIdftMantW-1-:StoreTopW];
  assign top_im = wr_value.im[KtIdftMantW-1-:StoreTopW];
  assign wr_word.coarse = !((top_re == '0 || top_re == '1) && (top_im == '0 || top_im == '1));
  assign wr_word.re = wr_word.coarse ? wr_value.re[KtIdftMantW-1:KtIdftCoarseShift]
                                     : wr_value.re[KtIdftStoreW-1:0];
  assign wr_word.im = wr_word.coarse ? wr_value.im[KtIdftMantW-1:KtIdftCoarseShift]
                                     : wr_value.im[KtIdftStoreW-1:0];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic          bank_write;
    logic          bank_read;
    kt_idft_word_t rd_word;

    assign bank_write = write && (wr_bank == 1'(b));
    assign bank_read = read && (rd_bank == 1'(b));

    kt_ram_sp #(
        .WIDTH($bits(kt_idft_word_t)),
        .DEPTH(KtIdftMaxLength)
    ) u_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? wr_addr : rd_addr),
        .wdata(wr_word),
        .rdata(rd_word)
    );

    // WORD UNPACKING
    assign rd_data[b].re = rd_word.coarse ? {rd_word.re, KtIdftCoarseShift'(0)}
                                          : KtIdftMantW'(rd_word.re);
    assign rd_data[b].im = rd_word.coarse ? {rd_word.im, KtIdftCoarseShift'(0)}
                                          : KtIdftMantW'(rd_word.im);
  end

endmodule
