// Assertions and cover points for one IDFT stage, attached by bind.
module kt_idft_stage_chk
  import kt_idft_pkg::*;
  import kt_idft_tables_pkg::*;
#(
    parameter  int Depth = 32,
    localparam int CreditW = $clog2(Depth + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           write,
    input logic                           write_last,
    input logic        [KtIdftAddrW-1:0]  write_addr,
    input logic        [KtIdftIndexW-1:0] write_index,
    input kt_idft_cplx_t                  write_value,
    input logic                           wr_bank,
    input logic                           issue,
    input logic                           rd_bank,
    input logic                           frame_start,
    input logic        [KtIdftRadixW-1:0] drain,
    input logic        [KtIdftRadixW-1:0] radix,
    input logic                           butterfly_first,
    input logic signed [KtIdftAccW-1:0]   acc_re     [KtIdftMaxRadix],
    input logic signed [KtIdftAccW-1:0]   acc_im     [KtIdftMaxRadix],
    input logic                           load,
    input logic        [KtIdftRadixW-1:0] emit_left,
    input logic signed [KtIdftAccW-1:0]   emit_re,
    input logic signed [KtIdftAccW-1:0]   emit_im,
    input logic        [KtIdftGrowthW-1:0] emit_growth,
    input logic                           emit_valid,
    input logic                           fifo_ready,
    input logic        [CreditW-1:0]      credit_used,
    input logic        [CreditW-1:0]      fifo_count,
    input logic        [1:0]              bank_full
);

  localparam int CountW = KtIdftAddrW + 1;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  logic [CountW-1:0] written;
  logic [KtIdftAddrW-1:0] write_length;

  assign write_length = kt_idft_length(write_index).length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (write) begin
      written <= write_last ? '0 : written + 1'b1;
    end
  end

  function automatic logic fits(logic signed [KtIdftAccW-1:0] value,
                                logic [KtIdftGrowthW-1:0] growth);
    logic signed [KtIdftAccW-1:0] shifted;
    shifted = value >>> (KtIdftTwFrac + int'(growth));
    return shifted >= -(KtIdftAccW'(1) <<< (KtIdftMantW - 1))
        && shifted < (KtIdftAccW'(1) <<< (KtIdftMantW - 1)) - 1;
  endfunction

  function automatic logic stored_exactly(logic signed [KtIdftMantW-1:0] re,
                                          logic signed [KtIdftMantW-1:0] im);
    logic signed [KtIdftMantW-1:0] limit;
    limit = KtIdftMantW'(1) <<< (KtIdftStoreW - 1);
    return (re >= -limit && re < limit && im >= -limit && im < limit)
        || (re[KtIdftCoarseShift-1:0] == '0 && im[KtIdftCoarseShift-1:0] == '0);
  endfunction

  // BUFFERS
  a_banks_apart :
  assert property (write && issue |-> wr_bank != rd_bank);

  a_write_in_range :
  assert property (write |-> write_addr < write_length);

  a_frame_length :
  assert property (write |-> write_last == (CountW'(written) == CountW'(write_length) - 1'b1));

  a_read_full_bank :
  assert property (issue |-> bank_full[rd_bank]);

  a_word_exact :
  assert property (write |-> stored_exactly(write_value.re, write_value.im));

  // BUTTERFLY SUMS
  logic acc_clear;

  always_comb begin
    acc_clear = 1'b1;
    for (int q = 0; q < KtIdftMaxRadix; q++) begin
      acc_clear = acc_clear && (acc_re[q] == '0) && (acc_im[q] == '0);
    end
  end

  a_first_from_zero :
  assert property (butterfly_first |-> acc_clear);

  // BUTTERFLY OUTPUT
  a_hold_not_overwritten :
  assert property (load |-> emit_left <= 1);

  a_result_fits :
  assert property (emit_left != '0 |-> fits(emit_re, emit_growth) && fits(emit_im, emit_growth));

  a_fifo_room :
  assert property (emit_valid |-> fifo_ready);

  a_credit_range :
  assert property (credit_used <= CreditW'(Depth));

  a_credit_covers_fifo :
  assert property (fifo_count <= credit_used);

  // COVERAGE
  c_drain_wait :
  cover property (bank_full[rd_bank] && frame_start && drain >= radix);

  c_both_full :
  cover property (bank_full == 2'b11);

endmodule
