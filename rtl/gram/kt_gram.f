rtl/gram/kt_gram_pkg.sv
rtl/gram/kt_gram_array.sv
rtl/gram/kt_gram_scale.sv
rtl/gram/kt_gram_rows.sv
rtl/gram/kt_gram.sv
