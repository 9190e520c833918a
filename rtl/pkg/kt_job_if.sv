// Job start events, in ring order.
interface kt_job_if;
  import kt_pkg::*;

  logic              valid;
  logic              ready;
  logic [KtTagW-1:0] tag;
  logic              no_data;  // status only: BAD_DESCRIPTOR or UNSUPPORTED

  modport src(output valid, tag, no_data, input ready);
  modport dst(input valid, tag, no_data, output ready);
endinterface
