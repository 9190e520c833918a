rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_mat_if.sv
rtl/pkg/kt_step_if.sv
rtl/pkg/kt_re_if.sv
rtl/pkg/kt_stat_if.sv
-f rtl/common/kt_common.f
-f rtl/sme/kt_sme.f
syn/kt_sme_flat.sv
