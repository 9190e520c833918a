+define+KT_TB_NETLIST
-f dv/macros/macros.f
+incdir+dv/model
+incdir+dv/tb
rtl/pkg/kt_pkg.sv
dv/tb/kt_tb_pkg.sv
dv/tb/kt_tb_clkrst.sv
dv/tb/kt_tb_apb.sv
dv/tb/kt_tb_apb_chk.sv
dv/tb/kt_tb_axi_mem.sv
dv/tb/kt_tb_axi_rd_chk.sv
dv/tb/kt_tb_axi_wr_chk.sv
dv/tb/kt_tb_axi_chk.sv
dv/tb/kt_tb_order_chk.sv
dv/tb/kt_tb_netlist_binds.sv
dv/tb/kt_tb_top.sv
