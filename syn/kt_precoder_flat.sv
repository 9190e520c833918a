// The precoder export with flat ports, so that it can be synthesized as a unit.
module kt_precoder_flat
  import kt_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            chan_valid,
    input  kt_sc_flags_t                                    chan_flags,
    input  logic         [ KtAntPairW-1:0]                  chan_pair,
    input  logic                                            chan_last,
    input  kt_iq16_t     [            1:0][KtMaxLayers-1:0] chan_h,
    input  kt_iq16_t     [            1:0][  KtSymbols-1:0] chan_y,
    output logic                                            chan_ready,
    input  logic                                            inv_valid,
    input  kt_eq_info_t                                     inv_info,
    input  logic         [            5:0]                  inv_slot,
    input  logic                                            inv_is_mf,
    input  logic         [   KtLayerW-1:0]                  inv_row,
    input  logic                                            inv_last,
    input  kt_cm18_t     [KtMaxLayers-1:0]                  inv_data,
    output logic                                            inv_ready,
    output logic                                            out_valid,
    output logic         [     KtTagW-1:0]                  out_tag,
    output logic         [      KtRbW-1:0]                  out_rb,
    output logic         [KtPrecLineW-1:0]                  out_line,
    output logic                                            out_last,
    output logic         [  KtWrDataW-1:0]                  out_data,
    input  logic                                            out_ready,
    input  logic         [     KtTags-1:0]                  drop_tag,
    output logic         [     KtTags-1:0]                  busy_tag
);

  kt_sc_if chan_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) inv_link ();
  kt_prec_if out_link ();

  // CHANNEL
  assign chan_link.valid = chan_valid;
  assign chan_link.flags = chan_flags;
  assign chan_link.pair = chan_pair;
  assign chan_link.last = chan_last;
  assign chan_link.h = chan_h;
  assign chan_link.y = chan_y;
  assign chan_ready = chan_link.ready;

  // INVERSE
  assign inv_link.valid = inv_valid;
  assign inv_link.info = inv_info;
  assign inv_link.slot = inv_slot;
  assign inv_link.is_mf = inv_is_mf;
  assign inv_link.row = inv_row;
  assign inv_link.last = inv_last;
  assign inv_link.data = inv_data;
  assign inv_ready = inv_link.ready;

  // LINES
  assign out_valid = out_link.valid;
  assign out_tag = out_link.tag;
  assign out_rb = out_link.rb;
  assign out_line = out_link.line;
  assign out_last = out_link.last;
  assign out_data = out_link.data;
  assign out_link.ready = out_ready;

  kt_precoder u_precoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .chan    (chan_link.dst),
      .inv     (inv_link.dst),
      .out     (out_link.src),
      .drop_tag(drop_tag),
      .busy_tag(busy_tag)
  );

endmodule
