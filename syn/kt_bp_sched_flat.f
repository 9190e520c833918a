rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_mat_if.sv
rtl/pkg/kt_step_if.sv
rtl/pkg/kt_hold_if.sv
-f rtl/common/kt_common.f
-f rtl/sched/kt_sched.f
syn/kt_bp_sched_flat.sv
