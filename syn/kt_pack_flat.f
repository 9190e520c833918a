rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_job_if.sv
rtl/pkg/kt_llr_if.sv
rtl/pkg/kt_stat_if.sv
rtl/pkg/kt_prec_if.sv
rtl/pkg/kt_dfts_if.sv
rtl/pkg/kt_wr_if.sv
rtl/pkg/kt_done_if.sv
-f rtl/common/kt_common.f
-f rtl/pack/kt_pack.f
syn/kt_pack_flat.sv
