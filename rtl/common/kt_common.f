rtl/common/kt_ram_pkg.sv
rtl/common/kt_lzc.sv
rtl/common/kt_ram_sp.sv
rtl/common/kt_ram_1r1w.sv
rtl/common/kt_fifo.sv
rtl/common/kt_skid.sv
rtl/common/kt_grant.sv
rtl/common/kt_rsqrt_table.sv
rtl/common/kt_rsqrt.sv
rtl/common/kt_recip_table.sv
rtl/common/kt_recip.sv
