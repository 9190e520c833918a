rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_re_if.sv
rtl/pkg/kt_llr_if.sv
rtl/pkg/kt_rd_if.sv
rtl/pkg/kt_idft_if.sv
rtl/pkg/kt_dfts_if.sv
rtl/pkg/kt_hold_if.sv
-f rtl/common/kt_common.f
rtl/sme/kt_sme_gain.sv
-f rtl/idft/kt_idft.f
-f rtl/idft/kt_dfts.f
syn/kt_dfts_pass_flat.sv
