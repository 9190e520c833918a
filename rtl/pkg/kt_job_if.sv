// Job start events, in ring order.
interface kt_job_if;
  import kt_pkg::*;

  logic              valid;
  logic              ready;
  logic [KtTagW-1:0] tag;
  logic              no_data;  // status only: BAD_DESCRIPTOR or UNSUPPORTED
  logic [      31:0] cycles;  // since the descriptor's arrival, saturating

  modport src(output valid, tag, no_data, cycles, input ready);
  modport dst(input valid, tag, no_data, cycles, output ready);
endinterface
