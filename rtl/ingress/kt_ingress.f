rtl/ingress/kt_ingress_pkg.sv
rtl/ingress/kt_ingress_stream.sv
rtl/ingress/kt_ingress.sv
