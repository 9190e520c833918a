// The transform pass with its IDFT, the demapper input mux and flat ports, so that it can be synthesized as a unit.
module kt_dfts_pass_flat
  import kt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kt_ctx_t      [        KtTags-1:0] ctx_table,
    input  logic         [        KtTags-1:0] ctx_abort,
    input  logic                              sme_valid,
    output logic                              sme_ready,
    input  logic         [        KtTagW-1:0] sme_tag,
    input  logic         [         KtScW-1:0] sme_sc,
    input  logic         [     KtSymbolW-1:0] sme_symbol,
    input  logic                              sme_job_last,
    input  logic                              sme_transform,
    input  kt_re_lane_t  [KtLanesPerBeat-1:0] sme_lane,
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
    output logic                              demap_valid,
    output logic         [        KtTagW-1:0] demap_tag,
    output logic         [         KtScW-1:0] demap_sc,
    output logic         [     KtSymbolW-1:0] demap_symbol,
    output logic                              demap_job_last,
    output logic                              demap_transform,
    output kt_re_lane_t  [KtLanesPerBeat-1:0] demap_lane,
    input  logic                              demap_ready,
    output logic                              hold_done_valid,
    output logic         [        KtTagW-1:0] hold_done_tag,
    output logic         [        KtTags-1:0] busy_tag
);

  kt_ctx_if ctx_link ();
  kt_re_if sme_link ();
  kt_llr_if llr_link ();
  kt_dfts_if dfts_link ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_link ();
  kt_re_if pass_link ();
  kt_re_if demap_link ();
  kt_hold_if hold_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // EQUALIZER BEATS
  assign sme_link.valid = sme_valid;
  assign sme_link.tag = sme_tag;
  assign sme_link.sc = sme_sc;
  assign sme_link.symbol = sme_symbol;
  assign sme_link.job_last = sme_job_last;
  assign sme_link.transform = sme_transform;
  assign sme_link.lane = sme_lane;
  assign sme_ready = sme_link.ready;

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

  // DEMAPPER BEATS
  assign demap_valid = demap_link.valid;
  assign demap_tag = demap_link.tag;
  assign demap_sc = demap_link.sc;
  assign demap_symbol = demap_link.symbol;
  assign demap_job_last = demap_link.job_last;
  assign demap_transform = demap_link.transform;
  assign demap_lane = demap_link.lane;
  assign demap_link.ready = demap_ready;

  // HOLD
  assign hold_done_valid = hold_link.done_valid;
  assign hold_done_tag = hold_link.done_tag;

  kt_dfts_pass u_dfts_pass (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .tap     (sme_link.mon),
      .llr_tap (llr_link.mon),
      .link    (dfts_link.pass),
      .rd      (rd_link.client),
      .out     (pass_link.src),
      .hold    (hold_link.pass),
      .busy_tag(busy_tag)
  );

  kt_dfts_mux u_dfts_mux (
      .clk  (clk),
      .rst_n(rst_n),
      .pass (pass_link.dst),
      .sme  (sme_link.dst),
      .out  (demap_link.src)
  );

endmodule
