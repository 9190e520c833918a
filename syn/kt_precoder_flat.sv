// The precoder export with its channel and inverse taps and flat ports, so that it can be synthesized as a unit.
module kt_precoder_flat
  import kt_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  kt_ctx_t      [     KtTags-1:0]                  ctx_table,
    input  logic         [     KtTags-1:0]                  ctx_abort,
    input  logic                                            ingress_valid,
    input  kt_sc_flags_t                                    ingress_flags,
    input  logic         [ KtAntPairW-1:0]                  ingress_pair,
    input  logic                                            ingress_last,
    input  kt_iq16_t     [            1:0][KtMaxLayers-1:0] ingress_h,
    input  kt_iq16_t     [            1:0][  KtSymbols-1:0] ingress_y,
    output logic                                            ingress_ready,
    output logic                                            gram_valid,
    output kt_sc_flags_t                                    gram_flags,
    output logic         [ KtAntPairW-1:0]                  gram_pair,
    output logic                                            gram_last,
    output kt_iq16_t     [            1:0][KtMaxLayers-1:0] gram_h,
    output kt_iq16_t     [            1:0][  KtSymbols-1:0] gram_y,
    input  logic                                            gram_ready,
    input  logic                                            sched_valid,
    input  kt_eq_info_t                                     sched_info,
    input  logic         [            5:0]                  sched_slot,
    input  logic                                            sched_is_mf,
    input  logic         [   KtLayerW-1:0]                  sched_row,
    input  logic                                            sched_last,
    input  kt_cm18_t     [KtMaxLayers-1:0]                  sched_data,
    output logic                                            sched_ready,
    output logic                                            sme_valid,
    output kt_eq_info_t                                     sme_info,
    output logic         [            5:0]                  sme_slot,
    output logic                                            sme_is_mf,
    output logic         [   KtLayerW-1:0]                  sme_row,
    output logic                                            sme_last,
    output kt_cm18_t     [KtMaxLayers-1:0]                  sme_data,
    input  logic                                            sme_ready,
    output logic                                            out_valid,
    output logic         [     KtTagW-1:0]                  out_tag,
    output logic         [      KtRbW-1:0]                  out_rb,
    output logic         [KtPrecLineW-1:0]                  out_line,
    output logic                                            out_last,
    output logic         [  KtWrDataW-1:0]                  out_data,
    input  logic                                            out_ready,
    output logic         [     KtTags-1:0]                  busy_tag
);

  kt_ctx_if ctx_link ();
  kt_sc_if ingress_link ();
  kt_sc_if gram_link ();
  kt_sc_if chan_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sched_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) inv_link ();
  kt_prec_if out_link ();

  logic              inv_start;
  logic [KtTagW-1:0] inv_start_tag;
  logic [ KtScW-1:0] inv_start_sc;
  logic [KtTags-1:0] busy_tap;
  logic [KtTags-1:0] busy_unit;

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // CHANNEL FROM INGRESS
  assign ingress_link.valid = ingress_valid;
  assign ingress_link.flags = ingress_flags;
  assign ingress_link.pair = ingress_pair;
  assign ingress_link.last = ingress_last;
  assign ingress_link.h = ingress_h;
  assign ingress_link.y = ingress_y;
  assign ingress_ready = ingress_link.ready;

  // CHANNEL TO GRAM ARRAY
  assign gram_valid = gram_link.valid;
  assign gram_flags = gram_link.flags;
  assign gram_pair = gram_link.pair;
  assign gram_last = gram_link.last;
  assign gram_h = gram_link.h;
  assign gram_y = gram_link.y;
  assign gram_link.ready = gram_ready;

  // INVERSE FROM SCHEDULER
  assign sched_link.valid = sched_valid;
  assign sched_link.info = sched_info;
  assign sched_link.slot = sched_slot;
  assign sched_link.is_mf = sched_is_mf;
  assign sched_link.row = sched_row;
  assign sched_link.last = sched_last;
  assign sched_link.data = sched_data;
  assign sched_ready = sched_link.ready;

  // INVERSE TO SMALL-MATRIX ENGINE
  assign sme_valid = sme_link.valid;
  assign sme_info = sme_link.info;
  assign sme_slot = sme_link.slot;
  assign sme_is_mf = sme_link.is_mf;
  assign sme_row = sme_link.row;
  assign sme_last = sme_link.last;
  assign sme_data = sme_link.data;
  assign sme_link.ready = sme_ready;

  // LINES
  assign out_valid = out_link.valid;
  assign out_tag = out_link.tag;
  assign out_rb = out_link.rb;
  assign out_line = out_link.line;
  assign out_last = out_link.last;
  assign out_data = out_link.data;
  assign out_link.ready = out_ready;

  // TAPS AND PRECODER
  kt_prec_chan_tap u_chan_tap (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx_link.user),
      .up           (ingress_link.dst),
      .gram         (gram_link.src),
      .prec         (chan_link.src),
      .inv_start    (inv_start),
      .inv_start_tag(inv_start_tag),
      .inv_start_sc (inv_start_sc),
      .busy_tag     (busy_tap)
  );

  kt_prec_inv_tap u_inv_tap (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx_link.user),
      .up       (sched_link.dst),
      .sme      (sme_link.src),
      .prec     (inv_link.src),
      .start    (inv_start),
      .start_tag(inv_start_tag),
      .start_sc (inv_start_sc)
  );

  kt_precoder u_precoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .chan    (chan_link.dst),
      .inv     (inv_link.dst),
      .out     (out_link.src),
      .drop_tag(ctx_link.abort),
      .busy_tag(busy_unit)
  );

  assign busy_tag = busy_tap | busy_unit;

endmodule
