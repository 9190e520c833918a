// Status record outcomes from the packer to the job queue, one per job in ring order.
interface kt_done_if;
  import kt_pkg::*;

  logic                  valid;
  logic     [KtTagW-1:0] tag;
  kt_code_e              code;  // code written in the record
  logic     [       7:0] detail;  // detail written in the record
  logic                  status_failed;  // status write got an error or timed out
  logic     [       7:0] status_detail;  // detail of the failed status write

  modport src(output valid, tag, code, detail, status_failed, status_detail);
  modport dst(input valid, tag, code, detail, status_failed, status_detail);
endinterface
