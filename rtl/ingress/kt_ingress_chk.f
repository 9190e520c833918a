rtl/ingress/kt_ingress_chk.sv
rtl/ingress/kt_ingress_stream_chk.sv
rtl/ingress/kt_ingress_binds.sv
