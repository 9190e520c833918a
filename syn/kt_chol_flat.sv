// The Cholesky engine with both streams on flat ports, so that it can be laid out as a unit.
module kt_chol_flat
  import kt_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                req_valid,
    input  kt_gram_info_t                       req_info,
    input  logic           [               5:0] req_slot,
    input  logic                                req_is_mf,
    input  logic           [      KtLayerW-1:0] req_row,
    input  logic                                req_last,
    input  kt_cm18_t       [   KtMaxLayers-1:0] req_data,
    output logic                                req_ready,
    output logic                                rsp_valid,
    output kt_eq_info_t                         rsp_info,
    output logic           [               5:0] rsp_slot,
    output logic                                rsp_is_mf,
    output logic           [      KtLayerW-1:0] rsp_row,
    output logic                                rsp_last,
    output kt_cm18_t       [   KtMaxLayers-1:0] rsp_data
);

  kt_mat_if #(.InfoT(kt_gram_info_t)) req_link ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) rsp_link ();

  // REQUEST
  assign req_link.valid = req_valid;
  assign req_link.info = req_info;
  assign req_link.slot = req_slot;
  assign req_link.is_mf = req_is_mf;
  assign req_link.row = req_row;
  assign req_link.last = req_last;
  assign req_link.data = req_data;
  assign req_ready = req_link.ready;

  // RESPONSE
  // The scheduler takes every response row, as in the full design.
  assign rsp_valid = rsp_link.valid;
  assign rsp_info = rsp_link.info;
  assign rsp_slot = rsp_link.slot;
  assign rsp_is_mf = rsp_link.is_mf;
  assign rsp_row = rsp_link.row;
  assign rsp_last = rsp_link.last;
  assign rsp_data = rsp_link.data;
  assign rsp_link.ready = 1'b1;

  kt_chol u_chol (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req_link.dst),
      .rsp  (rsp_link.src)
  );

endmodule
