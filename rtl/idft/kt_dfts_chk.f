rtl/idft/kt_dfts_pass_chk.sv
rtl/idft/kt_dfts_read_chk.sv
rtl/idft/kt_dfts_mux_chk.sv
rtl/idft/kt_dfts_binds.sv
