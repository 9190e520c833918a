rtl/pkg/kt_pkg.sv
rtl/pkg/kt_regs_if.sv
rtl/pkg/kt_rd_if.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_job_if.sv
rtl/pkg/kt_err_if.sv
rtl/pkg/kt_done_if.sv
-f rtl/common/kt_common.f
rtl/regs/kt_regs.sv
rtl/jobq/kt_desc_check.sv
rtl/jobq/kt_job_queue.sv
syn/kt_ctl_flat.sv
