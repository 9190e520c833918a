// Assertions for kt_gram_array, attached by bind.
module kt_gram_array_chk
  import kt_gram_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input gram_token_t issue_token,
    input gram_token_t sum_token
);

  localparam int TokenStages = 7;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // TOKEN PIPELINE
  // Reset must empty the token pipeline. A token left from before the reset would land stray sums
  // in a result bank and mark it ready, and the bank would then be sent with the next subcarrier.
  a_sum_token_known :
  assert property (!$isunknown(sum_token.valid));

  a_sum_token_issued :
  assert property (sum_token.valid |-> $past(issue_token.valid, TokenStages));

endmodule
