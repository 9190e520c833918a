rtl/pkg/kt_pkg.sv
rtl/pkg/kt_idft_if.sv
-f rtl/common/kt_common.f
rtl/idft/kt_idft_pkg.sv
rtl/idft/kt_idft_tables_pkg.sv
rtl/idft/kt_idft_banks.sv
rtl/idft/kt_idft_out.sv
