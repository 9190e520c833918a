// Assertions for kt_gram_array, attached by bind.
module kt_gram_array_chk
  import kt_pkg::*;
  import kt_gram_pkg::*;
#(
    parameter int Groups = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            issue_valid,
    input logic [Groups-1:0][GramSelW-1:0] issue_right,
    input logic                            sum_valid
);

  localparam int TokenStages = 7;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // TOKEN PIPELINE
  // Reset must empty the token pipeline. A token left from before the reset would land stray sums
  // in a result bank and mark it ready, and the bank would then be sent with the next subcarrier.
  a_sum_token_known :
  assert property (!$isunknown(sum_valid));

  a_sum_token_issued :
  assert property (sum_valid |-> $past(issue_valid, TokenStages));

  // OPERAND SELECT
  // A symbol operand past the last symbol reads zero.
  for (genvar group = 0; group < Groups; group++) begin : g_group
    a_symbol_in_range :
    assert property (issue_valid && issue_right[group][4] |-> issue_right[group][3:0] < 4'(KtSymbols));
  end

endmodule
