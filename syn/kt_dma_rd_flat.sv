// A DMA read manager with flat ports, so that it can be synthesized as a unit.
module kt_dma_rd_flat
  import kt_pkg::*;
#(
    parameter int DataW = KtSmpDataW
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  kt_ctx_t      [    KtTags-1:0] ctx_table,
    input  logic         [    KtTags-1:0] ctx_abort,
    input  logic         [KtTimeoutW-1:0] timeout,
    input  logic                          req_valid,
    output logic                          req_ready,
    input  logic         [   KtAddrW-1:0] req_addr,
    input  logic         [  KtBeatsW-1:0] req_beats,
    input  kt_rd_route_t                  req_route,
    output logic                          rsp_valid,
    output logic         [     DataW-1:0] rsp_data,
    output kt_rd_route_t                  rsp_route,
    output logic                          err_valid,
    output logic         [    KtTagW-1:0] err_tag,
    output kt_code_e                      err_code,
    output logic         [           7:0] err_detail,
    output logic         [   KtAddrW-1:0] err_addr,
    output logic                          err_fatal,
    input  logic                          err_ready,
    output logic         [    KtTags-1:0] busy_tag,
    output logic                          arvalid,
    input  logic                          arready,
    output logic         [  KtAxiIdW-1:0] arid,
    output logic         [   KtAddrW-1:0] araddr,
    output logic         [           7:0] arlen,
    output logic         [           2:0] arsize,
    output logic         [           1:0] arburst,
    output logic         [           3:0] arcache,
    output logic         [           2:0] arprot,
    input  logic                          rvalid,
    output logic                          rready,
    input  logic         [  KtAxiIdW-1:0] rid,
    input  logic         [     DataW-1:0] rdata,
    input  logic         [           1:0] rresp,
    input  logic                          rlast
);

  kt_ctx_if ctx_link ();
  kt_rd_if #(.DataW(DataW)) req_link ();
  kt_err_if err_link ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // REQUESTS
  assign req_link.req_valid = req_valid;
  assign req_link.req_addr = req_addr;
  assign req_link.req_beats = req_beats;
  assign req_link.req_route = req_route;
  assign req_ready = req_link.req_ready;
  assign rsp_valid = req_link.rsp_valid;
  assign rsp_data = req_link.rsp_data;
  assign rsp_route = req_link.rsp_route;

  // ERRORS
  assign err_valid = err_link.valid;
  assign err_tag = err_link.tag;
  assign err_code = err_link.code;
  assign err_detail = err_link.detail;
  assign err_addr = err_link.addr;
  assign err_fatal = err_link.fatal;
  assign err_link.ready = err_ready;

  kt_dma_rd #(
      .DataW(DataW)
  ) u_dma_rd (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .timeout (timeout),
      .req     (req_link.manager),
      .err     (err_link.src),
      .busy_tag(busy_tag),
      .arvalid (arvalid),
      .arready (arready),
      .arid    (arid),
      .araddr  (araddr),
      .arlen   (arlen),
      .arsize  (arsize),
      .arburst (arburst),
      .arcache (arcache),
      .arprot  (arprot),
      .rvalid  (rvalid),
      .rready  (rready),
      .rid     (rid),
      .rdata   (rdata),
      .rresp   (rresp),
      .rlast   (rlast)
  );

endmodule
