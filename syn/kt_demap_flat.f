rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_re_if.sv
rtl/pkg/kt_llr_if.sv
-f rtl/common/kt_common.f
-f rtl/demap/kt_demap.f
syn/kt_demap_flat.sv
