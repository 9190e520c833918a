// Per-subcarrier fault entry and SINR, in subcarrier order.
interface kt_stat_if;
  import kt_pkg::*;

  logic        valid;
  logic        ready;
  kt_sc_stat_t stat;

  modport src(output valid, stat, input ready);
  modport dst(input valid, stat, output ready);
endinterface
