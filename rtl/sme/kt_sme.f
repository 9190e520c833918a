rtl/sme/kt_sme_step_pkg.sv
rtl/sme/kt_sme_gain.sv
rtl/sme/kt_sme_round.sv
rtl/sme/kt_sme.sv
rtl/sme/kt_sme_dot.sv
rtl/sme/kt_sme_step_norm.sv
rtl/sme/kt_sme_step_test.sv
rtl/sme/kt_sme_step_init.sv
rtl/sme/kt_sme_step_load.sv
rtl/sme/kt_sme_step.sv
rtl/sme/kt_sme_top.sv
