// Formal harness for kt_rd_arb with requesters that hold their requests.
module kt_fv_rd_arb
  import kt_pkg::*;
#(
    parameter int DataW = 8,
    parameter int StallMax = 3  // longest run of ready withheld by the DMA
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      first_valid,
    input logic        [KtAddrW-1:0] first_addr,
    input logic       [KtBeatsW-1:0] first_beats,
    input kt_rd_route_t              first_route,
    input logic                      second_valid,
    input logic        [KtAddrW-1:0] second_addr,
    input logic       [KtBeatsW-1:0] second_beats,
    input kt_rd_route_t              second_route,
    input logic                      merged_ready,
    input logic                      rsp_valid,
    input logic          [DataW-1:0] rsp_data,
    input kt_rd_route_t              rsp_route
);

  localparam int WaitMax = 2 * StallMax + 1;

  kt_rd_if #(.DataW(DataW)) first ();
  kt_rd_if #(.DataW(DataW)) second ();
  kt_rd_if #(.DataW(DataW)) merged ();

  assign first.req_valid = first_valid;
  assign first.req_addr = first_addr;
  assign first.req_beats = first_beats;
  assign first.req_route = first_route;
  assign second.req_valid = second_valid;
  assign second.req_addr = second_addr;
  assign second.req_beats = second_beats;
  assign second.req_route = second_route;
  assign merged.req_ready = merged_ready;
  assign merged.rsp_valid = rsp_valid;
  assign merged.rsp_data = rsp_data;
  assign merged.rsp_route = rsp_route;

  kt_rd_arb u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .first (first),
      .second(second),
      .merged(merged)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // REQUESTERS HOLD A REFUSED REQUEST
  logic first_stalled;
  logic second_stalled;
  logic [KtAddrW+KtBeatsW+$bits(kt_rd_route_t)-1:0] first_held;
  logic [KtAddrW+KtBeatsW+$bits(kt_rd_route_t)-1:0] second_held;

  always_ff @(posedge clk) begin
    first_stalled <= rst_n && first_valid && !first.req_ready;
    second_stalled <= rst_n && second_valid && !second.req_ready;
    first_held <= {first_addr, first_beats, first_route};
    second_held <= {second_addr, second_beats, second_route};
  end

  always_comb begin
    if (first_stalled) assume (first_valid && {first_addr, first_beats, first_route} == first_held);
    if (second_stalled) assume (second_valid && {second_addr, second_beats, second_route} == second_held);
  end

  // DMA WITHHOLDS READY FOR AT MOST StallMax CYCLES
  logic [3:0] stall_run;

  always_ff @(posedge clk) begin
    if (!rst_n || !merged.req_valid || merged_ready) stall_run <= '0;
    else stall_run <= stall_run + 1'b1;
  end

  always_comb begin
    if (rst_n && merged.req_valid && stall_run == 4'(StallMax)) assume (merged_ready);
  end

  // WAITING REQUESTERS
  logic first_taken;
  logic second_taken;
  logic [3:0] first_wait;  // cycles the current first request has waited
  logic [3:0] second_wait;
  logic [1:0] first_passed;  // second requests taken while first waits
  logic [1:0] second_passed;

  assign first_taken  = first_valid && first.req_ready;
  assign second_taken = second_valid && second.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !first_valid || first_taken) begin
      first_wait   <= '0;
      first_passed <= '0;
    end else begin
      first_wait   <= first_wait + 1'b1;
      first_passed <= first_passed + 2'(second_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !second_valid || second_taken) begin
      second_wait   <= '0;
      second_passed <= '0;
    end else begin
      second_wait   <= second_wait + 1'b1;
      second_passed <= second_passed + 2'(first_taken);
    end
  end

  // MERGED REQUEST HELD WHILE REFUSED
  logic merged_stalled;
  logic [KtAddrW+KtBeatsW+$bits(kt_rd_route_t)-1:0] merged_held;

  always_ff @(posedge clk) begin
    merged_stalled <= rst_n && merged.req_valid && !merged_ready;
    merged_held <= {merged.req_addr, merged.req_beats, merged.req_route};
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_one_ready : assert (!(first.req_ready && second.req_ready));
      a_ready_from_merged : assert ((first.req_ready || second.req_ready) == merged_ready);
      a_first_routed :
      assert (!first_taken || (merged.req_valid && merged.req_addr == first_addr &&
                               merged.req_beats == first_beats && merged.req_route == first_route));
      a_second_routed :
      assert (!second_taken || (merged.req_valid && merged.req_addr == second_addr &&
                                merged.req_beats == second_beats && merged.req_route == second_route));
      a_taken_once : assert (!(merged.req_valid && merged_ready) || (first_taken != second_taken));
      a_merged_held :
      assert (!merged_stalled || (merged.req_valid &&
                                  {merged.req_addr, merged.req_beats, merged.req_route} == merged_held));
      a_first_passed_once : assert (first_passed <= 2'd1);
      a_second_passed_once : assert (second_passed <= 2'd1);
      a_first_wait_bound : assert (first_wait <= 4'(WaitMax));
      a_second_wait_bound : assert (second_wait <= 4'(WaitMax));
    end
    a_first_rsp :
    assert (first.rsp_valid == rsp_valid && first.rsp_data == rsp_data && first.rsp_route == rsp_route);
    a_second_rsp :
    assert (second.rsp_valid == rsp_valid && second.rsp_data == rsp_data && second.rsp_route == rsp_route);
  end

  // BOUND IS REACHED
  always_comb begin
    if (rst_n) begin
      c_first_wait_max : cover (first_wait == 4'(WaitMax) && first_taken);
      c_second_wait_max : cover (second_wait == 4'(WaitMax) && second_taken);
      c_first_passed : cover (first_passed == 2'd1 && first_taken);
    end
  end

endmodule
