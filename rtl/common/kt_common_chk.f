rtl/common/kt_fifo_chk.sv
rtl/common/kt_skid_chk.sv
rtl/common/kt_ram_sp_chk.sv
rtl/common/kt_ram_1r1w_chk.sv
rtl/common/kt_rsqrt_chk.sv
rtl/common/kt_recip_chk.sv
rtl/common/kt_common_binds.sv
