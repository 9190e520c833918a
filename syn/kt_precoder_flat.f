rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_sc_if.sv
rtl/pkg/kt_mat_if.sv
rtl/pkg/kt_prec_if.sv
-f rtl/common/kt_common.f
-f rtl/precoder/kt_precoder.f
-f rtl/precoder/kt_prec_tap.f
syn/kt_precoder_flat.sv
