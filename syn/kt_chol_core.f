rtl/pkg/kt_pkg.sv
-f rtl/common/kt_common.f
rtl/chol/kt_chol_pkg.sv
rtl/chol/kt_chol_mac.sv
rtl/chol/kt_chol_factor.sv
rtl/chol/kt_chol_subst.sv
rtl/chol/kt_chol_round.sv
rtl/chol/kt_chol_core.sv
