rtl/precoder/kt_prec_fork.sv
rtl/precoder/kt_prec_chan_tap.sv
rtl/precoder/kt_prec_inv_tap.sv
