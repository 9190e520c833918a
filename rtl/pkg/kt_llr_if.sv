// LLRs of four layer-REs per beat, in the order of kt_re_if.
interface kt_llr_if;
  import kt_pkg::*;

  logic                              valid;
  logic                              ready;
  logic         [        KtTagW-1:0] tag;
  logic         [         KtScW-1:0] sc;
  logic         [     KtSymbolW-1:0] symbol;
  logic                              job_last;
  logic                              transform;
  kt_llr_lane_t [KtLanesPerBeat-1:0] lane;

  modport src(output valid, tag, sc, symbol, job_last, transform, lane, input ready);
  modport dst(input valid, tag, sc, symbol, job_last, transform, lane, output ready);
endinterface
