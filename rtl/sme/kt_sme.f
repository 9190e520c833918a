rtl/sme/kt_sme_step_pkg.sv
rtl/sme/kt_sme_gain.sv
rtl/sme/kt_sme_round.sv
rtl/sme/kt_sme.sv
rtl/sme/kt_sme_dot.sv
rtl/sme/kt_sme_step_norm.sv
rtl/sme/kt_sme_step_test.sv
rtl/sme/kt_sme_step_init.sv
rtl/sme/kt_sme_step_bank.sv
rtl/sme/kt_sme_step_herm.sv
rtl/sme/kt_sme_step_load.sv
rtl/sme/kt_sme_step_seq.sv
rtl/sme/kt_sme_step_store.sv
rtl/sme/kt_sme_step_out.sv
rtl/sme/kt_sme_step_tail.sv
rtl/sme/kt_sme_step.sv
rtl/sme/kt_sme_top.sv
