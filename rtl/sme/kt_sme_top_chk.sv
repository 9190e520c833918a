// Assertions and cover points for the shared product array of kt_sme_top, attached by bind.
module kt_sme_top_chk (
    input logic clk,
    input logic rst_n,
    input logic eq_issue,
    input logic eq_yield,
    input logic eq_slot,
    input logic eq_split,
    input logic step_want,
    input logic step_grant,
    input logic step_split,
    input logic step_busy  // a step request is in the engine
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  a_control_known :
  assert property (!$isunknown({eq_issue, eq_yield, eq_slot, step_want, step_grant}));

  // ONE OWNER PER CYCLE
  // An issue at a reset edge is dropped, so the slot stays clear after it.
  a_slot_follows_issue :
  assert property (eq_slot == $past(eq_issue && rst_n));

  a_step_not_on_equalization :
  assert property (eq_slot |-> !(step_want && step_grant));

  a_yield_blocks_issue :
  assert property (eq_yield |-> !eq_issue);

  // PROGRESS
  // Each stream waits at most one cycle for the other, so the array never
  // closes a cycle of waits between the scheduler, which waits on both
  // streams, and the demapper, which waits on the equalization only.
  a_step_waits_one_cycle :
  assert property (step_want && !step_grant |=> step_grant);

  a_equalization_yields_once :
  assert property (eq_yield |=> !eq_yield);

  a_yield_only_for_step :
  assert property (eq_yield |-> step_want && !step_grant);

  // Splitting follows the owner's layer count.
  a_split_owner_known :
  assert property (!$isunknown(eq_slot ? eq_split : (step_want && step_grant ? step_split : 1'b0)));

  // COVERAGE
  c_step_refused :
  cover property (step_want && !step_grant);

  c_alternating :
  cover property (step_want && !step_grant ##1 step_want && step_grant ##1 step_want && !step_grant);

  c_split_equalization :
  cover property (eq_slot && eq_split);

  c_split_step :
  cover property (step_want && step_grant && step_split);

  c_both_busy :
  cover property (eq_issue && step_busy);

endmodule
