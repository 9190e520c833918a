// Assertions and cover points for the register block, attached by bind.
module kt_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       apb_pready,
    input logic       apb_pslverr,
    input logic [3:0] irq_status,
    input logic [3:0] irq_enable,
    input logic       irq,
    input logic [4:0] log_count,
    input logic       log_valid,
    input logic       log_push,
    input logic       log_overflow
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // APB
  a_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);

  a_no_wait_states :
  assert property (apb_psel && apb_penable |-> apb_pready);

  a_error_with_ready :
  assert property (apb_pslverr |-> apb_pready);

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !apb_pready && !apb_pslverr);

  // INTERRUPT
  a_irq_follows_status :
  assert property (1'b1 |=> irq == |(irq_status & $past(irq_enable)));

  // ERROR LOG
  a_log_bounded :
  assert property (log_count <= 5'd16);

  a_full_log_drops :
  assert property (log_valid && !log_push |-> log_count == 5'd16);

  c_log_overflow :
  cover property (log_overflow);

  c_irq :
  cover property (irq);

endmodule
