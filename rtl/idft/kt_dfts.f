rtl/idft/kt_dfts_tables_pkg.sv
rtl/idft/kt_dfts_read.sv
rtl/idft/kt_dfts_pass.sv
rtl/idft/kt_dfts_mux.sv
