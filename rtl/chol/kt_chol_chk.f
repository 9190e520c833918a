rtl/chol/kt_chol_chk.sv
rtl/chol/kt_chol_core_chk.sv
rtl/chol/kt_chol_binds.sv
