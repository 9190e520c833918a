// Checker binds for the precoder taps.
bind kt_prec_chan_tap kt_prec_chan_tap_chk #(
    .Beats(Beats)
) u_prec_chan_tap_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (ctx.abort),
    .up_valid     (up.valid),
    .up_ready     (up.ready),
    .gram_valid   (gram.valid),
    .gram_ready   (gram.ready),
    .gram_flags   (gram.flags),
    .gram_pair    (gram.pair),
    .gram_last    (gram.last),
    .want         (want),
    .hold_take    (hold_take),
    .hold_taken   (hold_taken),
    .hold_ready   (hold_ready),
    .stage_valid  (stage_valid),
    .fifo_in_ready(fifo_in_ready),
    .fifo_count   (fifo_count),
    .fifo_valid   (fifo_valid),
    .head_tag     (fifo_beat.key.tag),
    .head_sc      (fifo_beat.key.sc),
    .head_pair    (fifo_beat.pair),
    .head_match   (head_match),
    .release_state(release_state),
    .key_count    (key_count),
    .inv_start    (inv_start),
    .prec_valid   (prec.valid),
    .prec_ready   (prec.ready),
    .prec_pair    (prec.pair),
    .prec_last    (prec.last),
    .busy_tag     (busy_tag)
);

bind kt_prec_inv_tap kt_prec_inv_tap_chk u_prec_inv_tap_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .up_valid  (up.valid),
    .up_ready  (up.ready),
    .up_is_mf  (up.is_mf),
    .up_row    (up.row),
    .up_last   (up.last),
    .sme_valid (sme.valid),
    .sme_ready (sme.ready),
    .prec_valid(prec.valid),
    .prec_ready(prec.ready),
    .prec_open (prec_open),
    .prec_taken(prec_taken),
    .row0_held (row0_held),
    .want      (want),
    .start     (start)
);
