# Bounded proof of kt_dma_rd's burst table to depth 16, with four IDs, 128-bit beats, requests of 1
# to 4 beats below 8 KB and a TIMEOUT of 3 cycles. The subordinate takes addresses and returns beats
# after any delay and in any order between IDs, with RLAST on each burst's final beat and any RRESP.
# The cover task reaches a dropped late beat at step 10 and the reuse of that burst's ID at step 12.
# Left out: wrong RLAST, changes of TIMEOUT, the error events (their ready is free and their
# contents are not checked) and the port timeout.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top kt_fv_dma_rd -f files.f
prep -top kt_fv_dma_rd

[file files.f]
kt_pkg.sv
kt_ctx_if.sv
kt_rd_if.sv
kt_err_if.sv
kt_dma_port_timeout.sv
kt_dma_rd.sv
kt_fv_dma_rd.sv

[files]
../../rtl/pkg/kt_pkg.sv
../../rtl/pkg/kt_ctx_if.sv
../../rtl/pkg/kt_rd_if.sv
../../rtl/pkg/kt_err_if.sv
../../rtl/dma/kt_dma_port_timeout.sv
../../rtl/dma/kt_dma_rd.sv
kt_fv_dma_rd.sv
