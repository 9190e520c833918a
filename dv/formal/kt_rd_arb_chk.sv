// Assertions for kt_rd_arb: routing, response fan-out and progress of both requesters.
module kt_rd_arb_chk #(
    parameter int DataW = 512,
    parameter int StallMax = 3,  // longest run of ready withheld that the wait bound allows for
    parameter bit FirstPriority = 1'b0,  // the second requester waits as long as the first asks
    localparam int PayloadW = kt_pkg::KtAddrW + kt_pkg::KtBeatsW + $bits(kt_pkg::kt_rd_route_t),
    localparam int RspW = DataW + $bits(kt_pkg::kt_rd_route_t)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                first_valid,
    input logic                first_ready,
    input logic [PayloadW-1:0] first_payload,
    input logic                first_rsp_valid,
    input logic [    RspW-1:0] first_rsp,
    input logic                second_valid,
    input logic                second_ready,
    input logic [PayloadW-1:0] second_payload,
    input logic                second_rsp_valid,
    input logic [    RspW-1:0] second_rsp,
    input logic                merged_valid,
    input logic                merged_ready,
    input logic [PayloadW-1:0] merged_payload,
    input logic                merged_rsp_valid,
    input logic [    RspW-1:0] merged_rsp
);

  localparam logic [7:0] StallLimit = StallMax[7:0];
  localparam logic [7:0] WaitMax = 8'd2 * StallLimit + 8'd1;

  logic first_taken;
  logic second_taken;
  logic [7:0] stall_run;
  logic stall_long;  // ready was withheld longer than StallMax during the current wait
  logic [7:0] first_wait;
  logic [7:0] second_wait;
  logic [1:0] first_passed;  // second requests taken while first waits
  logic [1:0] second_passed;
  logic first_stall_long;
  logic second_stall_long;

  logic first_rsp_same;
  logic second_rsp_same;

  assign first_rsp_same = first_rsp_valid === merged_rsp_valid && first_rsp === merged_rsp;
  assign second_rsp_same = second_rsp_valid === merged_rsp_valid && second_rsp === merged_rsp;
  assign first_taken  = first_valid && first_ready;
  assign second_taken = second_valid && second_ready;
  assign stall_long   = merged_valid && !merged_ready && stall_run >= StallLimit;

  // WAIT COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n || !merged_valid || merged_ready) stall_run <= '0;
    else if (stall_run != '1) stall_run <= stall_run + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !first_valid || first_taken) begin
      first_wait <= '0;
      first_passed <= '0;
      first_stall_long <= 1'b0;
    end else begin
      if (first_wait != '1) first_wait <= first_wait + 1'b1;
      if (first_passed != '1) first_passed <= first_passed + 2'(second_taken);
      first_stall_long <= first_stall_long || stall_long;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !second_valid || second_taken) begin
      second_wait <= '0;
      second_passed <= '0;
      second_stall_long <= 1'b0;
    end else begin
      if (second_wait != '1) second_wait <= second_wait + 1'b1;
      if (second_passed != '1) second_passed <= second_passed + 2'(first_taken);
      second_stall_long <= second_stall_long || stall_long;
    end
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // REQUESTERS
  a_first_held :
  assert property (first_valid && !first_ready |=> first_valid && $stable(first_payload));

  a_second_held :
  assert property (second_valid && !second_ready |=> second_valid && $stable(second_payload));

  // ROUTING
  a_one_ready :
  assert property (!(first_ready && second_ready));

  a_ready_from_merged :
  assert property ((first_ready || second_ready) == merged_ready);

  a_first_routed :
  assert property (first_taken |-> merged_valid && merged_payload == first_payload);

  a_second_routed :
  assert property (second_taken |-> merged_valid && merged_payload == second_payload);

  a_taken_once :
  assert property (merged_valid && merged_ready |-> first_taken != second_taken);

  a_merged_held :
  assert property (merged_valid && !merged_ready |=> merged_valid && $stable(merged_payload));

  // PROGRESS
  a_first_passed_once :
  assert property (first_passed <= 2'd1);

  a_second_passed_once :
  assert property (FirstPriority || second_passed <= 2'd1);

  a_first_wait_bound :
  assert property (first_stall_long || first_wait <= WaitMax);

  a_second_wait_bound :
  assert property (FirstPriority || second_stall_long || second_wait <= WaitMax);

  // RESPONSES
  a_first_rsp :
  assert property (disable iff (1'b0) first_rsp_same);

  a_second_rsp :
  assert property (disable iff (1'b0) second_rsp_same);

  c_first_passed :
  cover property (first_passed == 2'd1 && first_taken);

  c_second_passed :
  cover property (second_passed == 2'd1 && second_taken);

endmodule
