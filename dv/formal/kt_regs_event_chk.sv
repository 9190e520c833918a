// Interrupt status and error log assertions for the register block, attached by bind.
module kt_regs_event_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:2] apb_word,  // word address
    input logic [ 3:0] apb_pwdata_low,
    input logic        apb_pstrb_low,
    input logic [ 3:0] irq_status,
    input logic [ 3:0] irq_events,
    input logic [ 4:0] log_count,
    input logic        log_valid,
    input logic        log_push,
    input logic        log_overflow
);

  localparam logic [11:0] AddrIrqStatus = 12'h040;
  localparam logic [11:0] AddrErrlogPop = 12'h054;

  logic write_access;
  logic [3:0] clears;
  logic pop_write;
  logic full_pop_push;

  assign write_access = apb_psel && apb_penable && apb_pwrite;
  assign clears = (write_access && {apb_word, 2'b00} == AddrIrqStatus && apb_pstrb_low) ?
      apb_pwdata_low : 4'h0;
  assign pop_write = write_access && {apb_word, 2'b00} == AddrErrlogPop;
  assign full_pop_push = log_count == 5'd16 && log_valid && pop_write;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // INTERRUPT STATUS
  a_event_keeps_bit :
  assert property (1'b1 |=> (irq_status & $past(irq_events)) == $past(irq_events));

  a_status_next :
  assert property (1'b1 |=> irq_status == (($past(irq_status) & ~$past(clears)) | $past(irq_events)));

  // ERROR LOG
  a_full_pop_accepts :
  assert property (full_pop_push |-> log_push);

  a_full_pop_keeps_full :
  assert property (full_pop_push |=> log_count == 5'd16);

  a_full_pop_no_overflow :
  assert property (full_pop_push |=> !log_overflow);

  c_full_pop_push :
  cover property (full_pop_push);

endmodule
