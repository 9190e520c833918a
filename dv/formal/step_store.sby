# Bounded proof of kt_sme_step_store's P rows to depth 10, on the flop banks of the default
# FLOP_MAX_BITS. One entry (4, c) of the upper triangle, with its column and buffer free, is followed
# through its line register into its P buffer and out of both read ports. Row 4 is the first to reuse
# a line. The compute side writes entries at random under the line and term rules of
# kt_sme_step_chk, and each buffer serves one read port per cycle. Only the followed entry carries a
# value, a free bit across its width, and it is compared at the ends of its two parts. memory_memx
# lets a read past the end of an array return any value, as synthesis may, where the simulators
# wrap the index. With a free row the task also passes to depth 10, in about two and a half minutes.
# Left out: other rows, R' and W, and a read in the cycle its row is written.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 10

[engines]
bmc: abc bmc3

[script]
read_slang --top kt_fv_step_store -G Row=4 -f files.f
hierarchy -top kt_fv_step_store
proc
memory_memx
prep -top kt_fv_step_store

[file files.f]
kt_pkg.sv
kt_sme_step_pkg.sv
kt_ram_pkg.sv
kt_ram_1r1w.sv
kt_sme_step_bank.sv
kt_sme_step_herm.sv
kt_sme_step_store.sv
kt_fv_step_store.sv

[files]
../../rtl/pkg/kt_pkg.sv
../../rtl/sme/kt_sme_step_pkg.sv
../../rtl/common/kt_ram_pkg.sv
../../rtl/common/kt_ram_1r1w.sv
../../rtl/sme/kt_sme_step_bank.sv
../../rtl/sme/kt_sme_step_herm.sv
../../rtl/sme/kt_sme_step_store.sv
kt_fv_step_store.sv
