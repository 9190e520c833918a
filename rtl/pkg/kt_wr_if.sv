// Write requests to the DMA write manager, their data and one completion each.
interface kt_wr_if;
  import kt_pkg::*;

  // REQUEST
  logic                          req_valid;
  logic                          req_ready;
  logic        [    KtAddrW-1:0] req_addr;  // 64-byte aligned
  logic        [   KtBeatsW-1:0] req_beats;  // 1 to 256, may cross 4 KB
  logic        [     KtTagW-1:0] req_tag;
  kt_wr_kind_e                   req_kind;

  // DATA, in request order
  logic                          w_valid;
  logic                          w_ready;
  logic        [  KtWrDataW-1:0] w_data;
  logic        [KtWrDataW/8-1:0] w_strb;
  logic                          w_last;  // last beat of the request

  // COMPLETION, one per request in any order
  logic                          b_valid;
  logic        [     KtTagW-1:0] b_tag;
  kt_wr_kind_e                   b_kind;
  logic        [            7:0] b_detail;  // 0 OK, else SLVERR, DECERR or timeout detail

  modport client(
      output req_valid, req_addr, req_beats, req_tag, req_kind, w_valid, w_data, w_strb, w_last,
      input req_ready, w_ready, b_valid, b_tag, b_kind, b_detail
  );
  modport manager(
      input req_valid, req_addr, req_beats, req_tag, req_kind, w_valid, w_data, w_strb, w_last,
      output req_ready, w_ready, b_valid, b_tag, b_kind, b_detail
  );
endinterface
