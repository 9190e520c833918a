dv/formal/kt_order_chk.sv
dv/formal/kt_rd_arb_chk.sv
dv/formal/kt_job_queue_ring_chk.sv
dv/formal/kt_regs_event_chk.sv
dv/formal/kt_formal_binds.sv
