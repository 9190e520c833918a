// Two-way fork of a link whose second side takes only the beats it wants.
module kt_prec_fork (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  logic want,          // the second side takes this beat too
    output logic first_valid,
    input  logic first_ready,
    output logic second_valid,
    input  logic second_ready,
    output logic second_taken   // the second side has taken the beat on the link
);

  // Both sides must take a wanted beat before the link moves on. A side that
  // has taken it waits with its valid low, so neither side sees a withdrawn beat.
  logic first_taken;

  assign first_valid  = in_valid && !first_taken;
  assign second_valid = in_valid && want && !second_taken;
  assign in_ready     = rst_n && (first_taken || first_ready) && (!want || second_taken || second_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_taken  <= 1'b0;
      second_taken <= 1'b0;
    end else if (in_valid && in_ready) begin
      first_taken  <= 1'b0;
      second_taken <= 1'b0;
    end else begin
      first_taken  <= first_taken || (first_valid && first_ready);
      second_taken <= second_taken || (second_valid && second_ready);
    end
  end

endmodule
