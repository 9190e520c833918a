// Register fields and events between the register block and the job queue.
interface kt_regs_if;
  import kt_pkg::*;

  // CONTROL
  logic                      enable;
  logic                      halt_clear;  // one-cycle pulse
  logic                      ring_reset;  // one-cycle pulse, ring resized
  logic     [   KtAddrW-1:8] ring_base;
  logic     [          12:0] ring_size;
  logic     [KtRingIdxW-1:0] prod_idx;
  logic     [KtTimeoutW-1:0] timeout;

  // STATE
  logic     [KtRingIdxW-1:0] cons_idx;
  logic                      busy;
  logic                      halted;

  // EVENTS, one-cycle pulses
  logic                      ev_done;
  logic                      ev_job_error;
  logic                      ev_fatal;

  // ERROR LOG PUSH
  logic                      log_valid;
  kt_code_e                  log_code;
  logic     [           7:0] log_detail;
  logic     [    KtTagW-1:0] log_tag;
  logic     [          31:0] log_job_id;
  logic     [   KtAddrW-1:0] log_addr;

  modport regs(
      output enable, halt_clear, ring_reset, ring_base, ring_size, prod_idx, timeout,
      input cons_idx, busy, halted,
               ev_done, ev_job_error, ev_fatal, log_valid, log_code, log_detail, log_tag, log_job_id, log_addr
  );
  modport queue(
      input enable, halt_clear, ring_reset, ring_base, ring_size, prod_idx, timeout,
      output cons_idx, busy, halted,
                ev_done, ev_job_error, ev_fatal, log_valid, log_code, log_detail, log_tag, log_job_id, log_addr
  );
endinterface
