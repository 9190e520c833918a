// Two-to-one read request arbiter that alternates between waiting requesters and shares the responses.
module kt_rd_arb #(
    parameter bit FirstPriority = 1'b0  // serve a waiting first requester ahead of the second
) (
    input logic            clk,
    input logic            rst_n,
          kt_rd_if.manager first,
          kt_rd_if.manager second,
          kt_rd_if.client  merged
);

  logic prefer_second;
  logic held;  // a request is on the merged link and not yet accepted
  logic held_second;
  logic pick_second;
  logic taken;

  // GRANT
  // A request that is not yet accepted keeps the grant, so the merged payload stays stable.
  always_comb begin
    if (held) begin
      pick_second = held_second;
    end else begin
      pick_second = second.req_valid && (!first.req_valid || (prefer_second && !FirstPriority));
    end
  end

  assign taken = merged.req_valid && merged.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_second <= 1'b0;
      held <= 1'b0;
      held_second <= 1'b0;
    end else begin
      if (taken) begin
        prefer_second <= !pick_second;
      end
      held <= merged.req_valid && !merged.req_ready;
      held_second <= pick_second;
    end
  end

  // REQUEST MUX
  assign merged.req_valid = pick_second ? second.req_valid : first.req_valid;
  assign merged.req_addr  = pick_second ? second.req_addr : first.req_addr;
  assign merged.req_beats = pick_second ? second.req_beats : first.req_beats;
  assign merged.req_route = pick_second ? second.req_route : first.req_route;
  assign first.req_ready  = merged.req_ready && !pick_second;
  assign second.req_ready = merged.req_ready && pick_second;

  // RESPONSES TO BOTH SINKS
  assign first.rsp_valid  = merged.rsp_valid;
  assign first.rsp_data   = merged.rsp_data;
  assign first.rsp_route  = merged.rsp_route;
  assign second.rsp_valid = merged.rsp_valid;
  assign second.rsp_data  = merged.rsp_data;
  assign second.rsp_route = merged.rsp_route;

endmodule
