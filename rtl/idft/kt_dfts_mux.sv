// Demapper input mux that serves transform beats ahead of the SME's beats.
module kt_dfts_mux (
    input logic        clk,
    input logic        rst_n,
          kt_re_if.dst pass,
          kt_re_if.dst sme,
          kt_re_if.src out
);

  logic pick_sme;

  // Transform beats go first whenever both wait.
  kt_grant #(
      .FirstPriority(1'b1)
  ) u_grant (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (pass.valid),
      .second_valid(sme.valid),
      .merged_ready(out.ready),
      .pick_second (pick_sme)
  );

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
