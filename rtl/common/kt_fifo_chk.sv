// Assertions and cover points for kt_fifo, attached by bind.
module kt_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // OCCUPANCY
  a_control_known :
  assert property (!$isunknown({in_ready, out_valid, count}));

  a_count_range :
  assert property (count <= COUNT_WIDTH'(DEPTH));

  a_no_push_when_full :
  assert property (count == COUNT_WIDTH'(DEPTH) |-> !in_ready);

  a_ready_when_not_full :
  assert property (count != COUNT_WIDTH'(DEPTH) |-> in_ready);

  a_no_pop_when_empty :
  assert property (count == '0 |-> !out_valid);

  a_valid_when_not_empty :
  assert property (count != '0 |-> out_valid);

  a_count_step :
  assert property ($past(rst_n) |-> count == $past(count) + $past(push) - $past(pop));

  // HANDSHAKES
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_in_held :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));

  // COVERAGE
  c_full :
  cover property (count == COUNT_WIDTH'(DEPTH));

  c_push_when_full :
  cover property (in_valid && !in_ready);

  c_push_and_pop :
  cover property (push && pop);

  c_fall_through :
  cover property (count == '0 && push ##1 pop);

  c_drain_from_full :
  cover property (count == COUNT_WIDTH'(DEPTH) ##[1:$] count == '0);

endmodule
