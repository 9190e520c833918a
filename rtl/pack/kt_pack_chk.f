rtl/pack/kt_pack_chk.sv
rtl/pack/kt_pack_lines_chk.sv
rtl/pack/kt_pack_binds.sv
