// The demapper with flat ports, so that it can be synthesized as a unit.
module kt_demap_flat
  import kt_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  kt_ctx_t      [        KtTags-1:0] ctx_table,
    input  logic         [        KtTags-1:0] ctx_abort,
    input  logic                              re_valid,
    output logic                              re_ready,
    input  logic         [        KtTagW-1:0] re_tag,
    input  logic         [         KtScW-1:0] re_sc,
    input  logic         [     KtSymbolW-1:0] re_symbol,
    input  logic                              re_job_last,
    input  logic                              re_transform,
    input  kt_re_lane_t  [KtLanesPerBeat-1:0] re_lane,
    output logic                              llr_valid,
    input  logic                              llr_ready,
    output logic         [        KtTagW-1:0] llr_tag,
    output logic         [         KtScW-1:0] llr_sc,
    output logic         [     KtSymbolW-1:0] llr_symbol,
    output logic                              llr_job_last,
    output logic                              llr_transform,
    output kt_llr_lane_t [KtLanesPerBeat-1:0] llr_lane,
    output logic         [        KtTags-1:0] busy_tag
);

  kt_ctx_if ctx_link ();
  kt_re_if re_link ();
  kt_llr_if llr_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // RE
  assign re_link.valid = re_valid;
  assign re_link.tag = re_tag;
  assign re_link.sc = re_sc;
  assign re_link.symbol = re_symbol;
  assign re_link.job_last = re_job_last;
  assign re_link.transform = re_transform;
  assign re_link.lane = re_lane;
  assign re_ready = re_link.ready;

  // LLR
  assign llr_valid = llr_link.valid;
  assign llr_tag = llr_link.tag;
  assign llr_sc = llr_link.sc;
  assign llr_symbol = llr_link.symbol;
  assign llr_job_last = llr_link.job_last;
  assign llr_transform = llr_link.transform;
  assign llr_lane = llr_link.lane;
  assign llr_link.ready = llr_ready;

  kt_demap u_demap (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .re      (re_link.dst),
      .llr     (llr_link.src),
      .busy_tag(busy_tag)
  );

endmodule
