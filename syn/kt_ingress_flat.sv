// Ingress with flat ports, so that it can be synthesized as a unit.
module kt_ingress_flat
  import kt_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  kt_ctx_t      [    KtTags-1:0]                  ctx_table,
    input  logic         [    KtTags-1:0]                  ctx_abort,
    input  logic                                           tile_valid,
    input  logic         [    KtTagW-1:0]                  tile_tag,
    input  logic         [     KtRbW-1:0]                  tile_index,
    input  logic                                           tile_last,
    input  logic                                           tile_upper,
    output logic                                           tile_ready,
    input  logic                                           chn_rsp_valid,
    input  logic         [KtChnDataW-1:0]                  chn_rsp_data,
    input  kt_rd_route_t                                   chn_rsp_route,
    input  logic                                           smp_rsp_valid,
    input  logic         [KtSmpDataW-1:0]                  smp_rsp_data,
    input  kt_rd_route_t                                   smp_rsp_route,
    output logic                                           sc_valid,
    output kt_sc_flags_t                                   sc_flags,
    output logic         [KtAntPairW-1:0]                  sc_pair,
    output logic                                           sc_last,
    output kt_iq16_t     [           1:0][KtMaxLayers-1:0] sc_h,
    output kt_iq16_t     [           1:0][  KtSymbols-1:0] sc_y,
    input  logic                                           sc_ready,
    output logic                                           err_valid,
    output logic         [    KtTagW-1:0]                  err_tag,
    output kt_code_e                                       err_code,
    output logic         [           7:0]                  err_detail,
    output logic         [   KtAddrW-1:0]                  err_addr,
    output logic                                           err_fatal,
    input  logic                                           err_ready,
    output logic         [    KtTags-1:0]                  busy_tag
);

  kt_ctx_if ctx_link ();
  kt_tile_if tile_link ();
  kt_rd_if #(.DataW(KtChnDataW)) chn_link ();
  kt_rd_if #(.DataW(KtSmpDataW)) smp_link ();
  kt_sc_if sc_link ();
  kt_err_if err_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // TILE
  assign tile_link.valid = tile_valid;
  assign tile_link.tag = tile_tag;
  assign tile_link.tile = tile_index;
  assign tile_link.last = tile_last;
  assign tile_link.upper = tile_upper;
  assign tile_ready = tile_link.ready;

  // READ BEATS
  assign chn_link.req_valid = 1'b0;
  assign chn_link.req_ready = 1'b0;
  assign chn_link.req_addr = '0;
  assign chn_link.req_beats = '0;
  assign chn_link.req_route = '0;
  assign chn_link.rsp_valid = chn_rsp_valid;
  assign chn_link.rsp_data = chn_rsp_data;
  assign chn_link.rsp_route = chn_rsp_route;
  assign smp_link.req_valid = 1'b0;
  assign smp_link.req_ready = 1'b0;
  assign smp_link.req_addr = '0;
  assign smp_link.req_beats = '0;
  assign smp_link.req_route = '0;
  assign smp_link.rsp_valid = smp_rsp_valid;
  assign smp_link.rsp_data = smp_rsp_data;
  assign smp_link.rsp_route = smp_rsp_route;

  // SUBCARRIERS
  assign sc_valid = sc_link.valid;
  assign sc_flags = sc_link.flags;
  assign sc_pair = sc_link.pair;
  assign sc_last = sc_link.last;
  assign sc_h = sc_link.h;
  assign sc_y = sc_link.y;
  assign sc_link.ready = sc_ready;

  // ERRORS
  assign err_valid = err_link.valid;
  assign err_tag = err_link.tag;
  assign err_code = err_link.code;
  assign err_detail = err_link.detail;
  assign err_addr = err_link.addr;
  assign err_fatal = err_link.fatal;
  assign err_link.ready = err_ready;

  kt_ingress u_ingress (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .tile    (tile_link.dst),
      .chn_rsp (chn_link.sink),
      .smp_rsp (smp_link.sink),
      .sc      (sc_link.src),
      .err     (err_link.src),
      .busy_tag(busy_tag)
  );

endmodule
