// The transform pass with its IDFT and flat ports, so that it can be synthesized as a unit.
module kt_dfts_pass_flat
  import kt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kt_ctx_t      [        KtTags-1:0] ctx_table,
    input  logic         [        KtTags-1:0] ctx_abort,
    input  logic                              tap_valid,
    input  logic                              tap_ready,
    input  logic         [        KtTagW-1:0] tap_tag,
    input  logic         [         KtScW-1:0] tap_sc,
    input  logic         [     KtSymbolW-1:0] tap_symbol,
    input  logic                              tap_job_last,
    input  logic                              tap_transform,
    input  kt_re_lane_t  [KtLanesPerBeat-1:0] tap_lane,
    input  logic                              llr_valid,
    input  logic                              llr_ready,
    input  logic         [        KtTagW-1:0] llr_tag,
    input  logic         [         KtScW-1:0] llr_sc,
    input  logic         [     KtSymbolW-1:0] llr_symbol,
    input  logic                              llr_job_last,
    input  logic                              llr_transform,
    input  kt_llr_lane_t [KtLanesPerBeat-1:0] llr_lane,
    input  logic                              fence_valid,
    input  logic         [        KtTagW-1:0] fence_tag,
    output logic                              sinr_valid,
    output logic         [        KtTagW-1:0] sinr_tag,
    output logic         [      KtLayerW-1:0] sinr_layer,
    output logic         [        KtRhoW-1:0] sinr_rho,
    output logic                              rd_req_valid,
    input  logic                              rd_req_ready,
    output logic         [       KtAddrW-1:0] rd_req_addr,
    output logic         [      KtBeatsW-1:0] rd_req_beats,
    output kt_rd_route_t                      rd_req_route,
    input  logic                              rd_rsp_valid,
    input  logic         [    KtSmpDataW-1:0] rd_rsp_data,
    input  kt_rd_route_t                      rd_rsp_route,
    output logic                              out_valid,
    output logic         [        KtTagW-1:0] out_tag,
    output logic         [         KtScW-1:0] out_sc,
    output logic         [     KtSymbolW-1:0] out_symbol,
    output logic                              out_job_last,
    output logic                              out_transform,
    output kt_re_lane_t  [KtLanesPerBeat-1:0] out_lane,
    input  logic                              out_ready,
    output logic                              hold_done_valid,
    output logic         [        KtTagW-1:0] hold_done_tag,
    output logic         [        KtTags-1:0] busy_tag
);

  kt_ctx_if ctx_link ();
  kt_re_if tap_link ();
  kt_llr_if llr_link ();
  kt_dfts_if dfts_link ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_link ();
  kt_re_if out_link ();
  kt_hold_if hold_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // EQUALIZER TAP
  assign tap_link.valid = tap_valid;
  assign tap_link.ready = tap_ready;
  assign tap_link.tag = tap_tag;
  assign tap_link.sc = tap_sc;
  assign tap_link.symbol = tap_symbol;
  assign tap_link.job_last = tap_job_last;
  assign tap_link.transform = tap_transform;
  assign tap_link.lane = tap_lane;

  // LLR TAP
  assign llr_link.valid = llr_valid;
  assign llr_link.ready = llr_ready;
  assign llr_link.tag = llr_tag;
  assign llr_link.sc = llr_sc;
  assign llr_link.symbol = llr_symbol;
  assign llr_link.job_last = llr_job_last;
  assign llr_link.transform = llr_transform;
  assign llr_link.lane = llr_lane;

  // FENCE AND SINR
  assign dfts_link.fence_valid = fence_valid;
  assign dfts_link.fence_tag = fence_tag;
  assign sinr_valid = dfts_link.sinr_valid;
  assign sinr_tag = dfts_link.sinr_tag;
  assign sinr_layer = dfts_link.sinr_layer;
  assign sinr_rho = dfts_link.sinr_rho;

  // SCRATCH READS
  assign rd_req_valid = rd_link.req_valid;
  assign rd_link.req_ready = rd_req_ready;
  assign rd_req_addr = rd_link.req_addr;
  assign rd_req_beats = rd_link.req_beats;
  assign rd_req_route = rd_link.req_route;
  assign rd_link.rsp_valid = rd_rsp_valid;
  assign rd_link.rsp_data = rd_rsp_data;
  assign rd_link.rsp_route = rd_rsp_route;

  // TRANSFORM BEATS
  assign out_valid = out_link.valid;
  assign out_tag = out_link.tag;
  assign out_sc = out_link.sc;
  assign out_symbol = out_link.symbol;
  assign out_job_last = out_link.job_last;
  assign out_transform = out_link.transform;
  assign out_lane = out_link.lane;
  assign out_link.ready = out_ready;

  // HOLD
  assign hold_done_valid = hold_link.done_valid;
  assign hold_done_tag = hold_link.done_tag;

  kt_dfts_pass u_dfts_pass (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .tap     (tap_link.mon),
      .llr_tap (llr_link.mon),
      .link    (dfts_link.pass),
      .rd      (rd_link.client),
      .out     (out_link.src),
      .hold    (hold_link.pass),
      .busy_tag(busy_tag)
  );

endmodule
