// Assertions for the IDFT output buffer, attached by bind.
module kt_idft_out_chk
  import kt_idft_pkg::*;
  import kt_idft_tables_pkg::*;
#(
    parameter  int Depth = 8,
    localparam int CreditW = $clog2(Depth + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          write,
    input logic                          write_last,
    input logic [KtIdftAddrW-1:0]        write_addr,
    input logic [KtIdftIndexW-1:0]       write_index,
    input kt_idft_cplx_t                 write_value,
    input logic                          wr_bank,
    input logic                          issue,
    input logic                          rd_bank,
    input logic [1:0]                    bank_full,
    input logic                          push,
    input logic                          fifo_ready,
    input logic [CreditW-1:0]            credit_used,
    input logic [CreditW-1:0]            fifo_count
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

  function automatic logic stored_exactly(logic signed [KtIdftMantW-1:0] re,
                                          logic signed [KtIdftMantW-1:0] im);
    logic signed [KtIdftMantW-1:0] limit;
    limit = KtIdftMantW'(1) <<< (KtIdftStoreW - 1);
    return (re >= -limit && re < limit && im >= -limit && im < limit)
        || (re[KtIdftCoarseShift-1:0] == '0 && im[KtIdftCoarseShift-1:0] == '0);
  endfunction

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

  a_fifo_room :
  assert property (push |-> fifo_ready);

  a_credit_range :
  assert property (credit_used <= CreditW'(Depth));

  a_credit_covers_fifo :
  assert property (fifo_count <= credit_used);

endmodule
