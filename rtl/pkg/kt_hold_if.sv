// End of a job's transform pass, from the pass to the scheduler hold.
interface kt_hold_if;
  import kt_pkg::*;

  logic              done_valid;  // last pass LLR of the job has entered the packer
  logic [KtTagW-1:0] done_tag;

  modport pass(output done_valid, done_tag);
  modport sched(input done_valid, done_tag);
endinterface
