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

  logic pick_second;

  kt_grant #(
      .FirstPriority(FirstPriority)
  ) u_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (first.req_valid),
      .second_valid(second.req_valid),
      .merged_ready(merged.req_ready),
      .pick_second (pick_second)
  );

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
