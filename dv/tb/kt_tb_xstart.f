-f dv/macros/macros.f
+incdir+dv/tb
rtl/pkg/kt_pkg.sv
dv/tb/kt_tb_xstart.sv
