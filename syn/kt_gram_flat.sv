// The Gram array with flat ports, so that it can be synthesized as a unit.
module kt_gram_flat
  import kt_pkg::*;
#(
    parameter int Lanes = 256
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  kt_ctx_t       [     KtTags-1:0]                  ctx_table,
    input  logic          [     KtTags-1:0]                  ctx_abort,
    input  logic                                             sc_valid,
    input  kt_sc_flags_t                                     sc_flags,
    input  logic          [ KtAntPairW-1:0]                  sc_pair,
    input  logic                                             sc_last,
    input  kt_iq16_t      [            1:0][KtMaxLayers-1:0] sc_h,
    input  kt_iq16_t      [            1:0][  KtSymbols-1:0] sc_y,
    output logic                                             sc_ready,
    output logic                                             mat_valid,
    output kt_gram_info_t                                    mat_info,
    output logic          [            5:0]                  mat_slot,
    output logic                                             mat_is_mf,
    output logic          [   KtLayerW-1:0]                  mat_row,
    output logic                                             mat_last,
    output kt_cm18_t      [KtMaxLayers-1:0]                  mat_data,
    input  logic                                             mat_ready,
    output logic          [     KtTags-1:0]                  busy_tag
);

  kt_ctx_if ctx_link ();
  kt_sc_if sc_link ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) mat_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // SC
  assign sc_link.valid = sc_valid;
  assign sc_link.flags = sc_flags;
  assign sc_link.pair = sc_pair;
  assign sc_link.last = sc_last;
  assign sc_link.h = sc_h;
  assign sc_link.y = sc_y;
  assign sc_ready = sc_link.ready;

  // MAT
  assign mat_valid = mat_link.valid;
  assign mat_info = mat_link.info;
  assign mat_slot = mat_link.slot;
  assign mat_is_mf = mat_link.is_mf;
  assign mat_row = mat_link.row;
  assign mat_last = mat_link.last;
  assign mat_data = mat_link.data;
  assign mat_link.ready = mat_ready;

  kt_gram #(
      .Lanes(Lanes)
  ) u_gram (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .sc      (sc_link.dst),
      .mat     (mat_link.src),
      .busy_tag(busy_tag)
  );

endmodule
