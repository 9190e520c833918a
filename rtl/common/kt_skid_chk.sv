// Assertions and cover points for kt_skid, attached by bind.
module kt_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [1:0] occupancy;

  // OCCUPANCY MODEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + 2'(in_valid && in_ready) - 2'(out_valid && out_ready);
    end
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge); a_control_known :
  assert property (!$isunknown({in_ready, out_valid}));

  a_no_push_when_full :
  assert property (occupancy == 2'd2 |-> !in_ready);

  a_ready_when_not_full :
  assert property (occupancy != 2'd2 |-> in_ready);

  a_no_pop_when_empty :
  assert property (occupancy == '0 |-> !out_valid);

  a_valid_when_not_empty :
  assert property (occupancy != '0 |-> out_valid);

  // HANDSHAKES
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_in_held :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));

  // COVERAGE
  c_skid_used :
  cover property (occupancy == 2'd2);

  c_stream :
  cover property ((in_valid && in_ready && out_valid && out_ready) [* 4]);

  c_refill_after_full :
  cover property (occupancy == 2'd2 ##1 in_ready ##1 in_valid && in_ready);

endmodule
