// The scheduler with flat ports, so that it can be synthesized as a unit.
module kt_bp_sched_flat
  import kt_pkg::*;
#(
    parameter bit HasIdft = 1'b1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  kt_ctx_t       [     KtTags-1:0] ctx_table,
    input  logic          [     KtTags-1:0] ctx_abort,
    input  logic                            gram_valid,
    input  kt_gram_info_t                   gram_info,
    input  logic          [            5:0] gram_slot,
    input  logic                            gram_is_mf,
    input  logic          [   KtLayerW-1:0] gram_row,
    input  logic                            gram_last,
    input  kt_cm18_t      [KtMaxLayers-1:0] gram_data,
    output logic                            gram_ready,
    output logic                            chol_req_valid,
    output kt_gram_info_t                   chol_req_info,
    output logic          [            5:0] chol_req_slot,
    output logic                            chol_req_is_mf,
    output logic          [   KtLayerW-1:0] chol_req_row,
    output logic                            chol_req_last,
    output kt_cm18_t      [KtMaxLayers-1:0] chol_req_data,
    input  logic                            chol_req_ready,
    input  logic                            chol_rsp_valid,
    input  kt_eq_info_t                     chol_rsp_info,
    input  logic          [            5:0] chol_rsp_slot,
    input  logic                            chol_rsp_is_mf,
    input  logic          [   KtLayerW-1:0] chol_rsp_row,
    input  logic                            chol_rsp_last,
    input  kt_cm18_t      [KtMaxLayers-1:0] chol_rsp_data,
    output logic                            chol_rsp_ready,
    output logic                            step_req_valid,
    output kt_step_req_t                    step_req_info,
    output logic          [            5:0] step_req_slot,
    output logic                            step_req_base,
    output logic          [   KtLayerW-1:0] step_req_row,
    output logic                            step_req_last,
    output kt_cm18_t      [KtMaxLayers-1:0] step_req_data,
    input  logic                            step_req_ready,
    input  logic                            step_rsp_valid,
    input  kt_step_rsp_t                    step_rsp_info,
    input  logic          [            5:0] step_rsp_slot,
    input  logic                            step_rsp_is_mf,
    input  logic          [   KtLayerW-1:0] step_rsp_row,
    input  logic                            step_rsp_last,
    input  kt_cm18_t      [KtMaxLayers-1:0] step_rsp_data,
    output logic                            step_rsp_ready,
    output logic                            sme_valid,
    output kt_eq_info_t                     sme_info,
    output logic          [            5:0] sme_slot,
    output logic                            sme_is_mf,
    output logic          [   KtLayerW-1:0] sme_row,
    output logic                            sme_last,
    output kt_cm18_t      [KtMaxLayers-1:0] sme_data,
    input  logic                            sme_ready,
    input  logic                            pass_hold_done_valid,
    input  logic          [     KtTagW-1:0] pass_hold_done_tag,
    output logic          [     KtTags-1:0] busy_tag
);

  kt_ctx_if ctx_link ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) gram_link ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) chol_req_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) chol_rsp_link ();
  kt_step_if step_req_link ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) step_rsp_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme_link ();
  kt_hold_if hold_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // GRAM
  assign gram_link.valid = gram_valid;
  assign gram_link.info = gram_info;
  assign gram_link.slot = gram_slot;
  assign gram_link.is_mf = gram_is_mf;
  assign gram_link.row = gram_row;
  assign gram_link.last = gram_last;
  assign gram_link.data = gram_data;
  assign gram_ready = gram_link.ready;

  // CHOL REQ
  assign chol_req_valid = chol_req_link.valid;
  assign chol_req_info = chol_req_link.info;
  assign chol_req_slot = chol_req_link.slot;
  assign chol_req_is_mf = chol_req_link.is_mf;
  assign chol_req_row = chol_req_link.row;
  assign chol_req_last = chol_req_link.last;
  assign chol_req_data = chol_req_link.data;
  assign chol_req_link.ready = chol_req_ready;

  // CHOL RSP
  assign chol_rsp_link.valid = chol_rsp_valid;
  assign chol_rsp_link.info = chol_rsp_info;
  assign chol_rsp_link.slot = chol_rsp_slot;
  assign chol_rsp_link.is_mf = chol_rsp_is_mf;
  assign chol_rsp_link.row = chol_rsp_row;
  assign chol_rsp_link.last = chol_rsp_last;
  assign chol_rsp_link.data = chol_rsp_data;
  assign chol_rsp_ready = chol_rsp_link.ready;

  // STEP REQ
  assign step_req_valid = step_req_link.valid;
  assign step_req_info = step_req_link.info;
  assign step_req_slot = step_req_link.slot;
  assign step_req_base = step_req_link.base;
  assign step_req_row = step_req_link.row;
  assign step_req_last = step_req_link.last;
  assign step_req_data = step_req_link.data;
  assign step_req_link.ready = step_req_ready;

  // STEP RSP
  assign step_rsp_link.valid = step_rsp_valid;
  assign step_rsp_link.info = step_rsp_info;
  assign step_rsp_link.slot = step_rsp_slot;
  assign step_rsp_link.is_mf = step_rsp_is_mf;
  assign step_rsp_link.row = step_rsp_row;
  assign step_rsp_link.last = step_rsp_last;
  assign step_rsp_link.data = step_rsp_data;
  assign step_rsp_ready = step_rsp_link.ready;

  // SME
  assign sme_valid = sme_link.valid;
  assign sme_info = sme_link.info;
  assign sme_slot = sme_link.slot;
  assign sme_is_mf = sme_link.is_mf;
  assign sme_row = sme_link.row;
  assign sme_last = sme_link.last;
  assign sme_data = sme_link.data;
  assign sme_link.ready = sme_ready;

  // PASS HOLD
  assign hold_link.done_valid = pass_hold_done_valid;
  assign hold_link.done_tag = pass_hold_done_tag;

  kt_bp_sched #(
      .HasIdft(HasIdft)
  ) u_bp_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx_link.user),
      .gram     (gram_link.dst),
      .chol_req (chol_req_link.src),
      .chol_rsp (chol_rsp_link.dst),
      .step_req (step_req_link.src),
      .step_rsp (step_rsp_link.dst),
      .sme      (sme_link.src),
      .pass_hold(hold_link.sched),
      .busy_tag (busy_tag)
  );

endmodule
