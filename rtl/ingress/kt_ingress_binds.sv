// Checker bind for the ingress.
bind kt_ingress kt_ingress_chk u_ingress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctx_valid    (ctx.valid),
    .ctx_abort    (ctx.abort),
    .slots        (slots),
    .chan_count   (chan_count),
    .smp_count    (smp_count),
    .slot_used    (slot_used),
    .chan_used    (chan_used),
    .slot_tail    (slot_tail),
    .tile_accept  (tile_accept),
    .chan_write   (chan0_write),
    .chan_slot    (chan0_slot),
    .chan_route   (chan0_route),
    .smp_write    (smp0_write),
    .smp_slot     (smp0_slot),
    .smp_route    (smp0_route),
    .chan_write_en(chan_write_en),
    .chan_read_en (chan_read_en),
    .smp_write_en (smp_write_en),
    .smp_read_en  (smp_read_en),
    .sc_valid     (sc.valid),
    .sc_ready     (sc.ready),
    .sc_flags     (sc.flags),
    .sc_pair      (sc.pair),
    .sc_last      (sc.last),
    .sc_h         (sc.h),
    .sc_y         (sc.y),
    .err_valid    (err.valid),
    .err_ready    (err.ready),
    .err_tag      (err.tag)
);

bind kt_ingress_stream kt_ingress_stream_chk u_stream_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .chan_read  (request_next.valid && request_next.chan_en),
    .layer_pair (request_next.layer_pair),
    .half_layers(head.half_layers)
);
