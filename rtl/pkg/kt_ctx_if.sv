// Context table as seen by every unit, indexed by job tag.
interface kt_ctx_if;
  import kt_pkg::*;

  kt_ctx_t     [KtTags-1:0] ctx;
  logic        [KtTags-1:0] valid;  // context holds a job
  logic        [KtTags-1:0] abort;  // job aborted, drop its tokens
  kt_job_err_t [KtTags-1:0] err;  // first error of the job
  logic                     halted;  // no write request may be issued while set

  modport owner(output ctx, valid, abort, err, halted);
  modport user(input ctx, valid, abort, err, halted);
endinterface
