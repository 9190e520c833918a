// The transform-precoding IDFT with flat ports, so that it can be synthesized as a unit.
module kt_idft_flat
  import kt_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic        [KtTagW-1:0] in_tag,
    input  logic        [ KtRbW-1:0] in_rb_count,
    input  logic                     in_last,
    input  logic signed [  KtXW-1:0] in_re,
    input  logic signed [  KtXW-1:0] in_im,
    output logic                     in_ready,
    output logic                     out_valid,
    output logic        [KtTagW-1:0] out_tag,
    output logic        [ KtRbW-1:0] out_rb_count,
    output logic                     out_last,
    output logic signed [  KtXW-1:0] out_re,
    output logic signed [  KtXW-1:0] out_im,
    input  logic                     out_ready,
    output logic                     busy
);

  kt_idft_if in_link ();
  kt_idft_if out_link ();

  // INPUT
  assign in_link.valid = in_valid;
  assign in_link.tag = in_tag;
  assign in_link.rb_count = in_rb_count;
  assign in_link.last = in_last;
  assign in_link.re = in_re;
  assign in_link.im = in_im;
  assign in_ready = in_link.ready;

  // OUTPUT
  assign out_valid = out_link.valid;
  assign out_tag = out_link.tag;
  assign out_rb_count = out_link.rb_count;
  assign out_last = out_link.last;
  assign out_re = out_link.re;
  assign out_im = out_link.im;
  assign out_link.ready = out_ready;

  kt_idft u_idft (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_link.dst),
      .out  (out_link.src),
      .busy (busy)
  );

endmodule
