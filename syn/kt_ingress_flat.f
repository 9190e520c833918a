rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_tile_if.sv
rtl/pkg/kt_rd_if.sv
rtl/pkg/kt_sc_if.sv
rtl/pkg/kt_err_if.sv
-f rtl/common/kt_common.f
-f rtl/ingress/kt_ingress.f
syn/kt_ingress_flat.sv
