// Testbench checkers and monitors bound into kt_mud.
bind kt_mud kt_tb_order_chk u_tb_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_awvalid(wr_awvalid),
    .wr_awready(wr_awready),
    .wr_awid   (wr_awid),
    .wr_awaddr (wr_awaddr),
    .wr_wvalid (wr_wvalid),
    .wr_wready (wr_wready),
    .wr_wlast  (wr_wlast),
    .wr_bvalid (wr_bvalid),
    .wr_bready (wr_bready),
    .wr_bid    (wr_bid)
);

bind kt_mud kt_tb_re_mon u_tb_re_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (re_link.valid),
    .ready     (re_link.ready),
    .tag       (re_link.tag),
    .sc        (re_link.sc),
    .symbol    (re_link.symbol),
    .lane      (re_link.lane),
    .ctx       (ctx_link.ctx),
    .step_valid(step_rsp.valid),
    .step_info (step_rsp.info),
    .step_last (step_rsp.last),
    .sme_valid (sme_link.valid),
    .sme_ready (sme_link.ready),
    .sme_info  (sme_link.info),
    .sme_last  (sme_link.last)
);
