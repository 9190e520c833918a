// Assertions and cover points for kt_sched_store, attached by bind.
module kt_sched_store_chk (
    input logic clk,
    input logic rst_n,
    input logic rsp_valid,
    input logic step_out_valid,
    input logic step_pop,
    input logic step_row_pass,
    input logic wr_en
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // STORE WRITES
  // A Cholesky row or a popped row of a passing step is written, and nothing else. The step
  // buffer keeps showing its last row after it drains, so a stray write there would rewrite an
  // entry that may since have been handed to another slot.
  a_write_known :
  assert property (!$isunknown(wr_en));

  a_write_has_source :
  assert property (wr_en |-> rsp_valid || (step_pop && step_row_pass));

  a_chol_row_written :
  assert property (rsp_valid |-> wr_en);

  a_step_row_written :
  assert property (step_pop && step_row_pass |-> wr_en);

  a_failed_step_not_written :
  assert property (step_pop && !step_row_pass && !rsp_valid |-> !wr_en);

  a_step_pop_valid :
  assert property (step_pop |-> step_out_valid);

  // COVERAGE
  c_failed_step_pop :
  cover property (step_pop && !step_row_pass && !rsp_valid);

  c_step_waits_for_chol :
  cover property (step_out_valid && step_row_pass && rsp_valid);

endmodule
