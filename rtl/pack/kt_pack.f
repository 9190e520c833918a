rtl/pack/kt_pack_pkg.sv
rtl/pack/kt_pack_bank.sv
rtl/pack/kt_pack_fill.sv
rtl/pack/kt_pack_drain.sv
rtl/pack/kt_pack_stat.sv
rtl/pack/kt_pack_lines.sv
rtl/pack/kt_pack_pass.sv
rtl/pack/kt_pack.sv
