rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_sc_if.sv
rtl/pkg/kt_mat_if.sv
-f rtl/common/kt_common.f
-f rtl/gram/kt_gram.f
syn/kt_gram_flat.sv
