-f rtl/kt_mud.f
-f rtl/kt_mud_chk.f
-f dv/formal/kt_formal_chk.f
+incdir+dv/model
+incdir+dv/tb
dv/tb/kt_tb_pkg.sv
dv/tb/kt_tb_clkrst.sv
dv/tb/kt_tb_apb.sv
dv/tb/kt_tb_apb_chk.sv
dv/tb/kt_tb_axi_mem.sv
dv/tb/kt_tb_axi_rd_chk.sv
dv/tb/kt_tb_axi_wr_chk.sv
dv/tb/kt_tb_axi_chk.sv
dv/tb/kt_tb_order_chk.sv
dv/tb/kt_tb_re_mon.sv
dv/tb/kt_tb_binds.sv
dv/tb/kt_tb_top.sv
