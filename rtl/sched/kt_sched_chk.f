rtl/sched/kt_bp_sched_chk.sv
rtl/sched/kt_sched_store_chk.sv
rtl/sched/kt_sched_input_chk.sv
rtl/sched/kt_sched_binds.sv
