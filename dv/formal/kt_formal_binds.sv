// Binds for the checkers whose properties the formal harnesses prove.
bind kt_fifo kt_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .track    (1'b1),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind kt_skid kt_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(2)
) u_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .track    (1'b1),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind kt_rd_arb kt_rd_arb_chk #(
    .DataW        ($bits(merged.rsp_data)),
    .FirstPriority(FirstPriority)
) u_rd_arb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .first_valid     (first.req_valid),
    .first_ready     (first.req_ready),
    .first_payload   ({first.req_addr, first.req_beats, first.req_route}),
    .first_rsp_valid (first.rsp_valid),
    .first_rsp       ({first.rsp_data, first.rsp_route}),
    .second_valid    (second.req_valid),
    .second_ready    (second.req_ready),
    .second_payload  ({second.req_addr, second.req_beats, second.req_route}),
    .second_rsp_valid(second.rsp_valid),
    .second_rsp      ({second.rsp_data, second.rsp_route}),
    .merged_valid    (merged.req_valid),
    .merged_ready    (merged.req_ready),
    .merged_payload  ({merged.req_addr, merged.req_beats, merged.req_route}),
    .merged_rsp_valid(merged.rsp_valid),
    .merged_rsp      ({merged.rsp_data, merged.rsp_route})
);

bind kt_job_queue kt_job_queue_ring_chk u_job_queue_ring_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state         (state_q),
    .alloc_ptr     (alloc_ptr_q),
    .check_done    (check_done),
    .fetch_idx     (fetch_idx_q),
    .cons_idx      (cons_idx_q),
    .ring_size     (regs.ring_size),
    .desc_req_valid(desc_rd.req_valid),
    .desc_req_tag  (desc_rd.req_route.tag),
    .pack_valid    (pack_job.valid),
    .pack_ready    (pack_job.ready),
    .pack_tag      (pack_job.tag),
    .done_valid    (done.valid),
    .done_tag      (done.tag)
);

bind kt_regs kt_regs_event_chk u_regs_event_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_word      (apb_paddr[11:2]),
    .apb_pwdata_low(apb_pwdata[3:0]),
    .apb_pstrb_low (apb_pstrb[0]),
    .irq_status  (irq_status_q),
    .irq_events  (irq_events),
    .log_count   (log_count_q),
    .log_valid   (regs.log_valid),
    .log_push    (log_push),
    .log_overflow(log_overflow_q)
);
