# FORMAL
# Proofs are stem:task of a .sby file in dv/formal. Long runs go first.
FORMAL_PROOFS := sched:bmc sched:progress sched:promote sched:cover_abort sched:cover_promote \
                 dma_rd:cover dma_rd:bmc job_queue:fixed job_queue:reach_reuse job_queue:inductive job_queue:resize \
                 job_queue:reach_four job_queue:reach_wrap job_queue:reach_desc_error job_queue:reach_abort \
                 fifo:flops fifo:ram skid rd_arb:prove rd_arb:cover regs:prove regs:cover \
                 step_store:bmc

.PHONY: formal
# sched:progress takes about 400 s of CPU alone, and CI runs the proofs beside coverage and mutants,
# so each task may take 30 minutes of wall time before it counts as failed, and more on a machine
# with few cores.
FORMAL_TIMEOUT ?= 1800
formal:
	python3 dv/formal/run_formal.py --build $(BUILD_DIR)/formal --jobs $(JOBS) --timeout $(FORMAL_TIMEOUT) $(FORMAL_PROOFS)
