// The small-matrix engine with both streams on flat ports, so that it can be synthesized as a unit.
module kt_sme_flat
  import kt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kt_ctx_t      [        KtTags-1:0] ctx_table,
    input  logic         [        KtTags-1:0] ctx_abort,
    input  logic                              mat_valid,
    input  kt_eq_info_t                       mat_info,
    input  logic         [               5:0] mat_slot,
    input  logic                              mat_is_mf,
    input  logic         [      KtLayerW-1:0] mat_row,
    input  logic                              mat_last,
    input  kt_cm18_t     [   KtMaxLayers-1:0] mat_data,
    output logic                              mat_ready,
    output logic                              re_valid,
    output logic         [        KtTagW-1:0] re_tag,
    output logic         [         KtScW-1:0] re_sc,
    output logic         [     KtSymbolW-1:0] re_symbol,
    output logic                              re_job_last,
    output kt_re_lane_t  [KtLanesPerBeat-1:0] re_lane,
    input  logic                              re_ready,
    output logic                              stat_valid,
    output kt_sc_stat_t                       stat_stat,
    input  logic                              stat_ready,
    input  logic                              req_valid,
    output logic                              req_ready,
    input  kt_step_req_t                      req_info,
    input  logic         [               5:0] req_slot,
    input  logic                              req_base,
    input  logic         [      KtLayerW-1:0] req_row,
    input  logic                              req_last,
    input  kt_cm18_t     [   KtMaxLayers-1:0] req_data,
    output logic                              rsp_valid,
    input  logic                              rsp_ready,
    output kt_step_rsp_t                      rsp_info,
    output logic         [               5:0] rsp_slot,
    output logic                              rsp_is_mf,
    output logic         [      KtLayerW-1:0] rsp_row,
    output logic                              rsp_last,
    output kt_cm18_t     [   KtMaxLayers-1:0] rsp_data,
    output logic         [        KtTags-1:0] busy_tag
);

  kt_ctx_if ctx_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) mat_link ();
  kt_re_if re_link ();
  kt_stat_if stat_link ();
  kt_step_if req_link ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) rsp_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // MAT
  assign mat_link.valid = mat_valid;
  assign mat_link.info = mat_info;
  assign mat_link.slot = mat_slot;
  assign mat_link.is_mf = mat_is_mf;
  assign mat_link.row = mat_row;
  assign mat_link.last = mat_last;
  assign mat_link.data = mat_data;
  assign mat_ready = mat_link.ready;

  // RE
  assign re_valid = re_link.valid;
  assign re_tag = re_link.tag;
  assign re_sc = re_link.sc;
  assign re_symbol = re_link.symbol;
  assign re_job_last = re_link.job_last;
  assign re_lane = re_link.lane;
  assign re_link.ready = re_ready;

  // STAT
  assign stat_valid = stat_link.valid;
  assign stat_stat = stat_link.stat;
  assign stat_link.ready = stat_ready;

  // STEP REQUEST AND RESPONSE
  assign req_link.valid = req_valid;
  assign req_link.info = req_info;
  assign req_link.slot = req_slot;
  assign req_link.base = req_base;
  assign req_link.row = req_row;
  assign req_link.last = req_last;
  assign req_link.data = req_data;
  assign req_ready = req_link.ready;

  assign rsp_valid = rsp_link.valid;
  assign rsp_info = rsp_link.info;
  assign rsp_slot = rsp_link.slot;
  assign rsp_is_mf = rsp_link.is_mf;
  assign rsp_row = rsp_link.row;
  assign rsp_last = rsp_link.last;
  assign rsp_data = rsp_link.data;
  assign rsp_link.ready = rsp_ready;

  kt_sme_top u_sme (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .mat     (mat_link.dst),
      .re      (re_link.src),
      .stat    (stat_link.src),
      .step_req(req_link.dst),
      .step_rsp(rsp_link.src),
      .busy_tag(busy_tag)
  );

endmodule
