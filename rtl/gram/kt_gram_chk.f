rtl/gram/kt_gram_chk.sv
rtl/gram/kt_gram_array_chk.sv
rtl/gram/kt_gram_binds.sv
