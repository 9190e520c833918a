# Unbounded proof of kt_rd_arb with a DMA that withholds ready for at most three cycles, and a cover run for the wait bound.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kt_fv_rd_arb kt_pkg.sv kt_rd_if.sv kt_grant.sv kt_rd_arb.sv kt_fv_rd_arb.sv
prep -top kt_fv_rd_arb

[files]
../../rtl/pkg/kt_pkg.sv
../../rtl/pkg/kt_rd_if.sv
../../rtl/common/kt_grant.sv
../../rtl/dma/kt_rd_arb.sv
kt_fv_rd_arb.sv
