// Inverse tap of the precoder export on the scheduler to small-matrix engine link.
module kt_prec_inv_tap
  import kt_pkg::*;
  import kt_precoder_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           kt_ctx_if.user     ctx,
           kt_mat_if.dst      up,
           kt_mat_if.src      sme,
           kt_mat_if.src      prec,
    output logic              start,      // row 0 of an inverse first offered to the precoder
    output logic [KtTagW-1:0] start_tag,
    output logic [ KtScW-1:0] start_sc
);

  logic [KtTagW-1:0] tag;
  logic [ KtScW-1:0] sc;
  logic [       4:0] layers;
  logic         prec_taken;
  logic         prec_open;  // rows 1 to U-1 of an inverse whose row 0 was taken
  logic         row0_held;  // row 0 offered to the precoder and not yet taken
  logic         want;
  logic         prec_take;
  logic         row_last;

  assign tag = up.info.gram.flags.tag;
  assign sc = up.info.gram.flags.sc;
  assign layers = up.info.gram.flags.layers;
  assign row_last = KtPrecLayersW'(up.row) == layers - 1'b1;

  // The choice is made when row 0 is first offered and kept until the last
  // row is taken, so an abort in between neither withdraws an offered row nor
  // leaves the precoder with part of an inverse.
  assign want = !up.is_mf && (prec_open || row0_held
      || (up.row == '0 && ctx.ctx[tag].precoder_en && kt_prec_rb_center(sc)
      && !ctx.abort[tag]));

  // FORK
  kt_prec_fork u_fork (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (up.valid),
      .in_ready    (up.ready),
      .want        (want),
      .first_valid (sme.valid),
      .first_ready (sme.ready),
      .second_valid(prec.valid),
      .second_ready(prec.ready),
      .second_taken(prec_taken)
  );

  assign sme.info  = up.info;
  assign sme.slot  = up.slot;
  assign sme.is_mf = up.is_mf;
  assign sme.row   = up.row;
  assign sme.last  = up.last;
  assign sme.data  = up.data;

  assign prec.info  = up.info;
  assign prec.slot  = up.slot;
  assign prec.is_mf = 1'b0;
  assign prec.row   = up.row;
  assign prec.last  = row_last;
  assign prec.data  = up.data;

  assign prec_take = prec.valid && prec.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prec_open <= 1'b0;
      row0_held <= 1'b0;
    end else begin
      if (prec_take) begin
        prec_open <= !row_last;
      end
      row0_held <= prec.valid && !prec.ready && up.row == '0;
    end
  end

  assign start     = prec.valid && up.row == '0 && !row0_held;
  assign start_tag = tag;
  assign start_sc  = sc;

endmodule
