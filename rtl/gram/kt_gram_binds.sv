// Checker bind for the Gram array.
bind kt_gram kt_gram_chk u_gram_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sc_valid    (sc.valid),
    .sc_ready    (sc.ready),
    .sc_last     (sc.last),
    .sc_pair     (sc.pair),
    .sc_flags    (sc.flags),
    .sc_size     (beat_size),
    .mat_valid   (mat.valid),
    .mat_ready   (mat.ready),
    .mat_is_mf   (mat.is_mf),
    .mat_row     (mat.row),
    .mat_last    (mat.last),
    .mat_data    (mat.data),
    .mat_info    (mat.info),
    .start       (start),
    .issue_end   (issue_end),
    .bank_busy   (bank_busy),
    .bank_tail   (bank_tail),
    .bank_take   (bank_take),
    .bank_release(bank_release),
    .queue_push  (u_rows.queue_push),
    .queue_ready (u_rows.queue_ready),
    .store_en    (store_write_en),
    .store_addr  (store_write_addr),
    .sum_token   (sum_token),
    .read_en     (store_read_en),
    .read_addr   (store_read_addr),
    .read_bank   (u_rows.pending.bank),
    .read_line   (u_rows.pending.line)
);

bind kt_gram_array kt_gram_array_chk #(
    .Groups(Groups)
) u_array_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue_valid(issue_token.valid),
    .issue_right(issue_right),
    .sum_valid  (sum_token.valid)
);
