rtl/sched/kt_bp_sched.sv
