// Assertions on the window write of kt_sched_input, attached by bind.
module kt_sched_input_chk #(
    parameter int WordW = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             win_wr_en,
    input logic [WordW-1:0] win_wr_addr,
    input logic [WordW-1:0] own_addr,
    input logic             alloc_event,
    input logic [WordW-1:0] alloc_word,
    input logic [WordW-1:0] write_word
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // EARLY ADDRESS
  // The registered address is the word that the allocation or the running
  // write pointer names, on every written word.
  a_write_addr :
  assert property (win_wr_en |-> win_wr_addr == (alloc_event ? alloc_word : write_word));

  a_addr_copies :
  assert property (win_wr_addr == own_addr);

endmodule
