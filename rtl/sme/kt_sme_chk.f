rtl/sme/kt_sme_chk.sv
rtl/sme/kt_sme_step_chk.sv
rtl/sme/kt_sme_step_bank_chk.sv
rtl/sme/kt_sme_step_store_chk.sv
rtl/sme/kt_sme_top_chk.sv
rtl/sme/kt_sme_binds.sv
