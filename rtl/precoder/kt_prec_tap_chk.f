rtl/precoder/kt_prec_chan_tap_chk.sv
rtl/precoder/kt_prec_inv_tap_chk.sv
rtl/precoder/kt_prec_tap_binds.sv
