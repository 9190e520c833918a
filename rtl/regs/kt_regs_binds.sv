// Checker binds for the register block.
bind kt_regs kt_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .irq_status  (irq_status_q),
    .irq_enable  (irq_enable_q),
    .irq         (irq),
    .log_count   (log_count_q),
    .log_valid   (regs.log_valid),
    .log_push    (log_push),
    .log_overflow(log_overflow_q)
);
