# Unbounded proof of kt_skid at WIDTH 3.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kt_fv_skid kt_skid.sv kt_fv_skid.sv
prep -top kt_fv_skid

[files]
../../rtl/common/kt_skid.sv
kt_fv_skid.sv
