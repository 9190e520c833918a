// Read requests to a DMA read manager and the beats it returns.
// Responses have no ready: every request is issued into reserved space.
interface kt_rd_if #(
    parameter int DataW = 512
);
  import kt_pkg::*;

  // REQUEST
  logic                        req_valid;
  logic                        req_ready;
  logic         [ KtAddrW-1:0] req_addr;
  logic         [KtBeatsW-1:0] req_beats;  // 1 to 256, may cross 4 KB
  kt_rd_route_t                req_route;

  // RESPONSE
  logic                        rsp_valid;
  logic         [   DataW-1:0] rsp_data;
  kt_rd_route_t                rsp_route;  // beat counts up from the request's beat

  modport requester(output req_valid, req_addr, req_beats, req_route, input req_ready);
  modport sink(input rsp_valid, rsp_data, rsp_route);
  modport client(
      output req_valid, req_addr, req_beats, req_route,
      input req_ready, rsp_valid, rsp_data, rsp_route
  );
  modport manager(
      input req_valid, req_addr, req_beats, req_route,
      output req_ready, rsp_valid, rsp_data, rsp_route
  );
endinterface
