rtl/pkg/kt_pkg.sv
-f rtl/common/kt_common.f
rtl/idft/kt_idft_pkg.sv
rtl/idft/kt_idft_tables_pkg.sv
rtl/idft/kt_idft_banks.sv
rtl/idft/kt_idft_stage.sv
