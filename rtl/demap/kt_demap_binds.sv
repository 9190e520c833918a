// Checker bind for the demapper.
bind kt_demap kt_demap_chk #(
    .DEPTH(Depth)
) u_demap_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .re_valid     (re.valid),
    .re_ready     (re.ready),
    .llr_valid    (llr.valid),
    .llr_ready    (llr.ready),
    .llr_tag      (llr.tag),
    .llr_sc       (llr.sc),
    .llr_symbol   (llr.symbol),
    .llr_job_last (llr.job_last),
    .llr_transform(llr.transform),
    .llr_dfts     (HasIdft ? ctx.ctx[llr.tag].dfts : '0),
    .llr_lane     (llr.lane),
    .occupancy    (occupancy),
    .push         (push),
    .fifo_ready   (fifo_ready),
    .discard      (discard),
    .busy_tag     (busy_tag)
);
