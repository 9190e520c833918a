rtl/demap/kt_demap_chk.sv
rtl/demap/kt_demap_binds.sv
