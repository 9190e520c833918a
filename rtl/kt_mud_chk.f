-f rtl/common/kt_common_chk.f
-f rtl/dma/kt_dma_chk.f
-f rtl/ingress/kt_ingress_chk.f
-f rtl/gram/kt_gram_chk.f
-f rtl/sched/kt_sched_chk.f
-f rtl/chol/kt_chol_chk.f
-f rtl/sme/kt_sme_chk.f
-f rtl/demap/kt_demap_chk.f
-f rtl/pack/kt_pack_chk.f
-f rtl/idft/kt_idft_chk.f
-f rtl/idft/kt_dfts_chk.f
-f rtl/precoder/kt_precoder_chk.f
-f rtl/precoder/kt_prec_tap_chk.f
rtl/regs/kt_regs_chk.sv
rtl/regs/kt_regs_binds.sv
rtl/jobq/kt_job_queue_chk.sv
rtl/jobq/kt_job_queue_binds.sv
