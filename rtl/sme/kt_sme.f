rtl/sme/kt_sme_gain.sv
rtl/sme/kt_sme_lane.sv
rtl/sme/kt_sme.sv
