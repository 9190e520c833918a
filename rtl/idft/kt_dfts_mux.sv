// Demapper input mux that serves transform beats ahead of the SME's beats.
module kt_dfts_mux (
    input logic        clk,
    input logic        rst_n,
          kt_re_if.dst pass,
          kt_re_if.dst sme,
          kt_re_if.src out
);

  logic held;  // a beat is on the output and not yet taken
  logic held_sme;
  logic pick_sme;

  // GRANT
  // An offered beat keeps the grant until it is taken, so the output stays stable.
  assign pick_sme = held ? held_sme : (sme.valid && !pass.valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_sme <= 1'b0;
    end else begin
      held <= out.valid && !out.ready;
      held_sme <= pick_sme;
    end
  end

  // BEAT MUX
  assign out.valid     = pick_sme ? sme.valid : pass.valid;
  assign out.tag       = pick_sme ? sme.tag : pass.tag;
  assign out.sc        = pick_sme ? sme.sc : pass.sc;
  assign out.symbol    = pick_sme ? sme.symbol : pass.symbol;
  assign out.job_last  = pick_sme ? sme.job_last : pass.job_last;
  assign out.transform = pick_sme ? sme.transform : pass.transform;
  assign out.lane      = pick_sme ? sme.lane : pass.lane;
  assign pass.ready    = out.ready && !pick_sme;
  assign sme.ready     = out.ready && pick_sme;

endmodule
