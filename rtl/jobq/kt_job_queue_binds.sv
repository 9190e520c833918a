// Checker binds for the job queue.
bind kt_job_queue kt_job_queue_chk u_job_queue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state_q),
    .free_ptr      (free_ptr_q),
    .cons_idx      (cons_idx_q),
    .ring_size     (regs.ring_size),
    .desc_req_valid(desc_rd.req_valid),
    .desc_req_ready(desc_rd.req_ready),
    .desc_req_addr (desc_rd.req_addr),
    .pack_valid    (pack_job.valid),
    .pack_ready    (pack_job.ready),
    .pack_tag      (pack_job.tag),
    .fetch_valid   (fetch_job.valid),
    .fetch_ready   (fetch_job.ready),
    .fetch_tag     (fetch_job.tag),
    .done_valid    (done.valid),
    .done_tag      (done.tag),
    .pipe_busy     (pipe_busy),
    .log_in_valid  (log_in_valid),
    .log_in_ready  (log_in_ready),
    .halted        (halted_q)
);
