// The packer with flat ports, so that it can be synthesized as a unit.
module kt_pack_flat
  import kt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kt_ctx_t      [        KtTags-1:0] ctx_table,
    input  logic         [        KtTags-1:0] ctx_valid,
    input  logic         [        KtTags-1:0] ctx_abort,
    input  kt_job_err_t  [        KtTags-1:0] ctx_err,
    input  logic                              ctx_halted,
    input  logic                              job_valid,
    output logic                              job_ready,
    input  logic         [        KtTagW-1:0] job_tag,
    input  logic                              job_no_data,
    input  logic         [              31:0] job_cycles,
    input  logic                              llr_valid,
    output logic                              llr_ready,
    input  logic         [        KtTagW-1:0] llr_tag,
    input  logic         [         KtScW-1:0] llr_sc,
    input  logic         [     KtSymbolW-1:0] llr_symbol,
    input  logic                              llr_job_last,
    input  logic                              llr_transform,
    input  kt_llr_lane_t [KtLanesPerBeat-1:0] llr_lane,
    input  logic                              stat_valid,
    output logic                              stat_ready,
    input  kt_sc_stat_t                       stat_record,
    input  logic                              prec_valid,
    output logic                              prec_ready,
    input  logic         [        KtTagW-1:0] prec_tag,
    input  logic         [         KtRbW-1:0] prec_rb,
    input  logic         [   KtPrecLineW-1:0] prec_line,
    input  logic                              prec_last,
    input  logic         [     KtWrDataW-1:0] prec_data,
    output logic                              fence_valid,
    output logic         [        KtTagW-1:0] fence_tag,
    input  logic                              sinr_valid,
    input  logic         [        KtTagW-1:0] sinr_tag,
    input  logic         [      KtLayerW-1:0] sinr_layer,
    input  logic         [        KtRhoW-1:0] sinr_rho,
    output logic                              req_valid,
    input  logic                              req_ready,
    output logic         [       KtAddrW-1:0] req_addr,
    output logic         [      KtBeatsW-1:0] req_beats,
    output logic         [        KtTagW-1:0] req_tag,
    output kt_wr_kind_e                       req_kind,
    output logic                              w_valid,
    input  logic                              w_ready,
    output logic         [     KtWrDataW-1:0] w_data,
    output logic         [   KtWrDataW/8-1:0] w_strb,
    output logic                              w_last,
    input  logic                              b_valid,
    input  logic         [        KtTagW-1:0] b_tag,
    input  kt_wr_kind_e                       b_kind,
    input  logic         [               7:0] b_detail,
    output logic                              done_valid,
    output logic         [        KtTagW-1:0] done_tag,
    output kt_code_e                          done_code,
    output logic         [               7:0] done_detail,
    output logic                              done_status_failed,
    output logic         [               7:0] done_status_detail,
    input  logic         [        KtTags-1:0] pipe_busy
);

  kt_ctx_if ctx_link ();
  kt_job_if job_link ();
  kt_llr_if llr_link ();
  kt_stat_if stat_link ();
  kt_prec_if prec_link ();
  kt_dfts_if dfts_link ();
  kt_wr_if wr_link ();
  kt_done_if done_link ();

  // CONTEXT AND JOBS
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = ctx_valid;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = ctx_err;
  assign ctx_link.halted = ctx_halted;

  assign job_link.valid = job_valid;
  assign job_link.tag = job_tag;
  assign job_link.no_data = job_no_data;
  assign job_link.cycles = job_cycles;
  assign job_ready = job_link.ready;

  // INPUT LINKS
  assign llr_link.valid = llr_valid;
  assign llr_link.tag = llr_tag;
  assign llr_link.sc = llr_sc;
  assign llr_link.symbol = llr_symbol;
  assign llr_link.job_last = llr_job_last;
  assign llr_link.transform = llr_transform;
  assign llr_link.lane = llr_lane;
  assign llr_ready = llr_link.ready;

  assign stat_link.valid = stat_valid;
  assign stat_link.stat = stat_record;
  assign stat_ready = stat_link.ready;

  assign prec_link.valid = prec_valid;
  assign prec_link.tag = prec_tag;
  assign prec_link.rb = prec_rb;
  assign prec_link.line = prec_line;
  assign prec_link.last = prec_last;
  assign prec_link.data = prec_data;
  assign prec_ready = prec_link.ready;

  assign dfts_link.sinr_valid = sinr_valid;
  assign dfts_link.sinr_tag = sinr_tag;
  assign dfts_link.sinr_layer = sinr_layer;
  assign dfts_link.sinr_rho = sinr_rho;
  assign fence_valid = dfts_link.fence_valid;
  assign fence_tag = dfts_link.fence_tag;

  // WRITE PORT
  assign req_valid = wr_link.req_valid;
  assign req_addr = wr_link.req_addr;
  assign req_beats = wr_link.req_beats;
  assign req_tag = wr_link.req_tag;
  assign req_kind = wr_link.req_kind;
  assign wr_link.req_ready = req_ready;
  assign w_valid = wr_link.w_valid;
  assign w_data = wr_link.w_data;
  assign w_strb = wr_link.w_strb;
  assign w_last = wr_link.w_last;
  assign wr_link.w_ready = w_ready;
  assign wr_link.b_valid = b_valid;
  assign wr_link.b_tag = b_tag;
  assign wr_link.b_kind = b_kind;
  assign wr_link.b_detail = b_detail;

  assign done_valid = done_link.valid;
  assign done_tag = done_link.tag;
  assign done_code = done_link.code;
  assign done_detail = done_link.detail;
  assign done_status_failed = done_link.status_failed;
  assign done_status_detail = done_link.status_detail;

  kt_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx_link.user),
      .job      (job_link.dst),
      .llr      (llr_link.dst),
      .stat     (stat_link.dst),
      .prec     (prec_link.dst),
      .dfts     (dfts_link.packer),
      .wr       (wr_link.client),
      .done     (done_link.src),
      .pipe_busy(pipe_busy)
  );

endmodule
