rtl/pkg/kt_pkg.sv
rtl/pkg/kt_idft_if.sv
-f rtl/common/kt_common.f
-f rtl/idft/kt_idft.f
syn/kt_idft_flat.sv
