rtl/pkg/kt_pkg.sv
rtl/pkg/kt_ctx_if.sv
rtl/pkg/kt_job_if.sv
rtl/pkg/kt_err_if.sv
rtl/pkg/kt_rd_if.sv
rtl/pkg/kt_wr_if.sv
rtl/pkg/kt_tile_if.sv
rtl/pkg/kt_sc_if.sv
rtl/pkg/kt_mat_if.sv
rtl/pkg/kt_step_if.sv
rtl/pkg/kt_re_if.sv
rtl/pkg/kt_llr_if.sv
rtl/pkg/kt_idft_if.sv
rtl/pkg/kt_dfts_if.sv
rtl/pkg/kt_hold_if.sv
rtl/pkg/kt_prec_if.sv
rtl/pkg/kt_stat_if.sv
rtl/pkg/kt_done_if.sv
rtl/pkg/kt_regs_if.sv
-f rtl/common/kt_common.f
rtl/regs/kt_regs.sv
rtl/jobq/kt_desc_check.sv
rtl/jobq/kt_job_queue.sv
-f rtl/dma/kt_dma.f
-f rtl/ingress/kt_ingress.f
-f rtl/gram/kt_gram.f
-f rtl/sched/kt_sched.f
-f rtl/chol/kt_chol.f
-f rtl/sme/kt_sme.f
-f rtl/demap/kt_demap.f
-f rtl/pack/kt_pack.f
-f rtl/idft/kt_idft.f
-f rtl/idft/kt_dfts.f
-f rtl/precoder/kt_precoder.f
-f rtl/precoder/kt_prec_tap.f
rtl/top/kt_mud.sv
