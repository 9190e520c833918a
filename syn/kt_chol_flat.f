rtl/pkg/kt_pkg.sv
rtl/pkg/kt_mat_if.sv
-f rtl/common/kt_common.f
-f rtl/chol/kt_chol.f
syn/kt_chol_flat.sv
