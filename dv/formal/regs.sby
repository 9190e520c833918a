# Unbounded proof of kt_regs by k-induction, and a cover run that reaches a full error log popped while an entry arrives.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top kt_fv_regs kt_pkg.sv kt_regs_if.sv kt_regs.sv kt_fv_regs.sv
prep -top kt_fv_regs

[files]
../../rtl/pkg/kt_pkg.sv
../../rtl/pkg/kt_regs_if.sv
../../rtl/regs/kt_regs.sv
kt_fv_regs.sv
