// Assertions and cover points for the job queue, attached by bind.
module kt_job_queue_chk
  import kt_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [    KtTags-1:0][1:0] state,
    input logic [    KtTagW-1:0]      free_ptr,
    input logic [KtRingIdxW-1:0]      cons_idx,
    input logic [          12:0]      ring_size,
    input logic                       desc_req_valid,
    input logic                       desc_req_ready,
    input logic [   KtAddrW-1:0]      desc_req_addr,
    input logic                       pack_valid,
    input logic                       pack_ready,
    input logic [    KtTagW-1:0]      pack_tag,
    input logic                       fetch_valid,
    input logic                       fetch_ready,
    input logic [    KtTagW-1:0]      fetch_tag,
    input logic                       done_valid,
    input logic [    KtTagW-1:0]      done_tag,
    input logic [    KtTags-1:0]      pipe_busy,
    input logic                       log_in_valid,
    input logic                       log_in_ready,
    input logic                       halted
);

  localparam logic [1:0] StateRun = 2'd3;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // HANDSHAKES
  a_desc_req_held :
  assert property (desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(desc_req_addr));

  // A halt withdraws a start that is offered and not yet taken.
  a_pack_held :
  assert property (pack_valid && !pack_ready |=>
      (pack_valid && $stable(pack_tag)) || (halted && !pack_valid));

  a_fetch_held :
  assert property (fetch_valid && !fetch_ready |=>
      (fetch_valid && $stable(fetch_tag)) || (halted && !fetch_valid));

  a_fetch_after_pack :
  assert property (fetch_valid |-> pack_tag == fetch_tag);

  // COMPLETION ORDER
  a_done_in_ring_order :
  assert property (done_valid |-> done_tag == free_ptr);

  a_done_of_running_job :
  assert property (done_valid |-> state[done_tag] == StateRun);

  a_done_after_drain :
  assert property (done_valid |-> !pipe_busy[done_tag]);

  a_cons_in_ring :
  assert property ({1'b0, cons_idx} < ring_size);

  // ERROR LOG
  a_log_never_dropped :
  assert property (log_in_valid |-> log_in_ready);

  // COVERAGE
  c_four_contexts :
  cover property (state[0] != 2'd0 && state[1] != 2'd0 && state[2] != 2'd0 && state[3] != 2'd0);

  c_halted :
  cover property (halted);

  c_done_wraps :
  cover property (done_valid && done_tag == 2'd3);

endmodule
