// Two-to-one grant that holds an offered request until the shared output takes it.
module kt_grant #(
    parameter bit FirstPriority = 1'b0  // serve a waiting first requester ahead of the second
) (
    input  logic clk,
    input  logic rst_n,
    input  logic first_valid,
    input  logic second_valid,
    input  logic merged_ready,
    output logic pick_second
);

  logic prefer_second;
  logic held;  // a request is on the shared output and not yet taken
  logic held_second;
  logic merged_valid;

  // GRANT
  // A request that is not yet taken keeps the grant, so the shared payload stays stable.
  always_comb begin
    if (held) begin
      pick_second = held_second;
    end else begin
      pick_second = second_valid && (!first_valid || (prefer_second && !FirstPriority));
    end
  end

  assign merged_valid = pick_second ? second_valid : first_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_second <= 1'b0;
      held <= 1'b0;
      held_second <= 1'b0;
    end else begin
      if (merged_valid && merged_ready) begin
        prefer_second <= !pick_second;
      end
      held <= merged_valid && !merged_ready;
      held_second <= pick_second;
    end
  end

endmodule
