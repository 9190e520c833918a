// Checker binds for the IDFT.
bind kt_idft kt_idft_chk u_idft_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_tag      (in.tag),
    .in_rb_count (in.rb_count),
    .in_last     (in.last),
    .in_re       (in.re),
    .in_im       (in.im),
    .in_addr     (in_addr),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_tag     (out.tag),
    .out_rb_count(out.rb_count),
    .out_last    (out.last),
    .out_re      (out.re),
    .out_im      (out.im),
    .busy        (busy)
);

bind kt_idft_stage kt_idft_stage_chk #(
    .Depth(Depth)
) u_idft_stage_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .write      (write),
    .write_last (in_token.last),
    .write_addr (in_token.addr),
    .write_index(in_token.index),
    .write_value(in_token.value),
    .wr_bank    (wr_bank),
    .issue      (issue),
    .rd_bank    (rd_bank),
    .frame_start(frame_start),
    .drain      (drain),
    .radix      (rd_params.radix),
    .butterfly_first(valid[11] && side[11].first),
    .acc_re     (acc_re),
    .acc_im     (acc_im),
    .load       (load),
    .emit_left  (emit_left),
    .emit_re    (hold_re[emit_q]),
    .emit_im    (hold_im[emit_q]),
    .emit_growth(hold_growth),
    .emit_valid (emit_valid),
    .fifo_ready (fifo_ready),
    .credit_used(credit_used),
    .fifo_count (fifo_count),
    .bank_full  (bank_full)
);

bind kt_idft_out kt_idft_out_chk #(
    .Depth(Depth)
) u_idft_out_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .write      (write),
    .write_last (in_token.last),
    .write_addr (in_token.addr),
    .write_index(in_token.index),
    .write_value(in_token.value),
    .wr_bank    (wr_bank),
    .issue      (issue),
    .rd_bank    (rd_bank),
    .bank_full  (bank_full),
    .push       (valid_5),
    .fifo_ready (fifo_ready),
    .credit_used(credit_used),
    .fifo_count (fifo_count)
);
