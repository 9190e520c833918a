# Bounded proofs of kt_bp_sched with four slots, a window of 20 words, four inverse-store entries,
# one or two layers and one Y row per subcarrier. The Cholesky engine answers each request once, in
# any slot order and after any delay, the step engine answers in request order after any delay,
# passing or failing, and the SME takes rows at any rate. Only the first lane of each row is kept,
# as a tag that names the subcarrier, its source and the row, so the proofs follow tags, not values.
# Task bmc leaves every choice free, to depth 22, where the first stepped subcarrier retires at 21.
# Task promote takes approximate jobs of one layer, a Gram side that never pauses, no aborts and
# engines that never refuse a request, to depth 30, where the first promoted subcarrier retires at
# step 29 (task cover_promote).
# Task progress takes exact jobs without aborts, a Gram side that never pauses, and engines and
# an SME that keep the fairness rules of the harness, to depth 33, where no gap between
# retirements exceeds 26 cycles. The first subcarrier has all its rows in at step 4, so a gap of 27
# cycles behind it would fall within the depth. A bound of 22 fails at step 28 with a gap of 23.
# Task cover_abort retires a subcarrier of the next job after an abort at step 24.
# Left out: matrix and Y values, the information words, wide rows above 8 layers, the transform
# pass hold and resets after the first.
[tasks]
bmc
promote
progress
cover_abort
cover_promote

[options]
bmc: mode bmc
bmc: depth 22
promote: mode bmc
promote: depth 30
progress: mode bmc
progress: depth 33
cover_abort: mode cover
cover_abort: depth 26
cover_promote: mode cover
cover_promote: depth 30

[engines]
smtbmc yices

[script]
bmc: read_slang --top kt_fv_sched -f files.f
promote: read_slang --top kt_fv_sched -G Modes=3'b100 -G Aborts=4'b0000 -G RequestStall=0 -G SourceStall=0 -G LayersMax=1 -f files.f
progress: read_slang --top kt_fv_sched -G Fair=1 -G Modes=3'b001 -G Aborts=4'b0000 -G SourceStall=0 -G Bound=26 -f files.f
cover_abort: read_slang --top kt_fv_sched -G Modes=3'b001 -G Aborts=4'b0011 -f files.f
cover_promote: read_slang --top kt_fv_sched -G Modes=3'b100 -G Aborts=4'b0000 -G RequestStall=0 -G SourceStall=0 -G LayersMax=1 -f files.f
prep -top kt_fv_sched
flatten
memory_map
opt -full
splitcells
opt_clean -purge

[file files.f]
kt_pkg.sv
kt_ctx_if.sv
kt_mat_if.sv
kt_step_if.sv
kt_hold_if.sv
kt_ram_pkg.sv
kt_ram_1r1w.sv
kt_fifo.sv
kt_sched_pkg.sv
kt_sched_input.sv
kt_sched_chol_reader.sv
kt_sched_step_reader.sv
kt_sched_store.sv
kt_sched_entries.sv
kt_sched_ports.sv
kt_sched_feed.sv
kt_bp_sched.sv
kt_fv_sched.sv

[files]
../../rtl/pkg/kt_pkg.sv
../../rtl/pkg/kt_ctx_if.sv
../../rtl/pkg/kt_mat_if.sv
../../rtl/pkg/kt_step_if.sv
../../rtl/pkg/kt_hold_if.sv
../../rtl/common/kt_ram_pkg.sv
../../rtl/common/kt_ram_1r1w.sv
../../rtl/common/kt_fifo.sv
../../rtl/sched/kt_sched_pkg.sv
../../rtl/sched/kt_sched_input.sv
../../rtl/sched/kt_sched_chol_reader.sv
../../rtl/sched/kt_sched_step_reader.sv
../../rtl/sched/kt_sched_store.sv
../../rtl/sched/kt_sched_entries.sv
../../rtl/sched/kt_sched_ports.sv
../../rtl/sched/kt_sched_feed.sv
../../rtl/sched/kt_bp_sched.sv
kt_fv_sched.sv
