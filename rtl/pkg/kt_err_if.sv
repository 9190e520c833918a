// Error reports from a unit to the job queue.
interface kt_err_if;
  import kt_pkg::*;

  logic                   valid;
  logic                   ready;
  logic     [ KtTagW-1:0] tag;
  kt_code_e               code;
  logic     [        7:0] detail;
  logic     [KtAddrW-1:0] addr;
  logic                   fatal;  // port unusable, tag not meaningful

  modport src(output valid, tag, code, detail, addr, fatal, input ready);
  modport dst(input valid, tag, code, detail, addr, fatal, output ready);
endinterface
