// Assertions for the output side of kt_precoder, attached by bind.
module kt_precoder_out_chk
  import kt_precoder_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  result_valid,
    input logic                                  ser_busy,
    input logic                                  header_push,
    input logic                                  weight_push,
    input logic                                  line_drop,
    input logic                                  fifo_ready,
    input logic [                KtPrecPosW-1:0] line_pos,
    input logic [$clog2(KtPrecFifoDepth+1)-1:0] fifo_count
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  a_group_not_overrun :
  assert property (result_valid |-> !ser_busy);

  a_push_has_room :
  assert property (header_push || weight_push |-> fifo_ready);

  a_header_alone :
  assert property (!(header_push && weight_push));

  a_header_at_line_start :
  assert property (header_push |-> line_pos == '0);

  a_fifo_count :
  assert property (32'(fifo_count) <= KtPrecFifoDepth);

  c_line_dropped :
  cover property (line_drop);

  c_fifo_full :
  cover property (32'(fifo_count) == KtPrecFifoDepth);

endmodule
