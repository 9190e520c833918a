// The DMA write manager with flat ports, so that it can be synthesized as a unit.
module kt_dma_wr_flat
  import kt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [ KtTimeoutW-1:0] timeout,
    input  logic                          req_valid,
    output logic                          req_ready,
    input  logic        [    KtAddrW-1:0] req_addr,
    input  logic        [   KtBeatsW-1:0] req_beats,
    input  logic        [     KtTagW-1:0] req_tag,
    input  kt_wr_kind_e                   req_kind,
    input  logic                          w_valid,
    output logic                          w_ready,
    input  logic        [  KtWrDataW-1:0] w_data,
    input  logic        [KtWrDataW/8-1:0] w_strb,
    input  logic                          w_last,
    output logic                          b_valid,
    output logic        [     KtTagW-1:0] b_tag,
    output kt_wr_kind_e                   b_kind,
    output logic        [            7:0] b_detail,
    output logic                          err_valid,
    output logic        [     KtTagW-1:0] err_tag,
    output kt_code_e                      err_code,
    output logic        [            7:0] err_detail,
    output logic        [    KtAddrW-1:0] err_addr,
    output logic                          err_fatal,
    input  logic                          err_ready,
    output logic                          awvalid,
    input  logic                          awready,
    output logic        [   KtAxiIdW-1:0] awid,
    output logic        [    KtAddrW-1:0] awaddr,
    output logic        [            7:0] awlen,
    output logic        [            2:0] awsize,
    output logic        [            1:0] awburst,
    output logic        [            3:0] awcache,
    output logic        [            2:0] awprot,
    output logic                          wvalid,
    input  logic                          wready,
    output logic        [  KtWrDataW-1:0] wdata,
    output logic        [KtWrDataW/8-1:0] wstrb,
    output logic                          wlast,
    input  logic                          bvalid,
    output logic                          bready,
    input  logic        [   KtAxiIdW-1:0] bid,
    input  logic        [            1:0] bresp
);

  kt_wr_if req_link ();
  kt_err_if err_link ();

  // REQUESTS
  assign req_link.req_valid = req_valid;
  assign req_link.req_addr = req_addr;
  assign req_link.req_beats = req_beats;
  assign req_link.req_tag = req_tag;
  assign req_link.req_kind = req_kind;
  assign req_ready = req_link.req_ready;

  // DATA
  assign req_link.w_valid = w_valid;
  assign req_link.w_data = w_data;
  assign req_link.w_strb = w_strb;
  assign req_link.w_last = w_last;
  assign w_ready = req_link.w_ready;

  // COMPLETIONS
  assign b_valid = req_link.b_valid;
  assign b_tag = req_link.b_tag;
  assign b_kind = req_link.b_kind;
  assign b_detail = req_link.b_detail;

  // ERRORS
  assign err_valid = err_link.valid;
  assign err_tag = err_link.tag;
  assign err_code = err_link.code;
  assign err_detail = err_link.detail;
  assign err_addr = err_link.addr;
  assign err_fatal = err_link.fatal;
  assign err_link.ready = err_ready;

  kt_dma_wr u_dma_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .timeout(timeout),
      .req    (req_link.manager),
      .err    (err_link.src),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

endmodule
