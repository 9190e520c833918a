// Equalized layer-REs, four per beat, in subcarrier, symbol, layer order.
interface kt_re_if;
  import kt_pkg::*;

  logic                             valid;
  logic                             ready;
  logic        [        KtTagW-1:0] tag;
  logic        [         KtScW-1:0] sc;
  logic        [     KtSymbolW-1:0] symbol;
  logic                             job_last;  // last beat of the job
  logic                             transform;  // beat of the transform pass
  kt_re_lane_t [KtLanesPerBeat-1:0] lane;

  modport src(output valid, tag, sc, symbol, job_last, transform, lane, input ready);
  modport dst(input valid, tag, sc, symbol, job_last, transform, lane, output ready);
endinterface
