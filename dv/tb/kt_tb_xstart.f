-f dv/macros/macros.f
rtl/pkg/kt_pkg.sv
dv/tb/kt_tb_xstart.sv
