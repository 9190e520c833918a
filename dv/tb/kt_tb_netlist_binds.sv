// Port-level checkers bound into a netlist of kt_mud.
bind kt_mud kt_tb_order_chk u_tb_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_awvalid(wr_awvalid),
    .wr_awready(wr_awready),
    .wr_awid   (wr_awid),
    .wr_awaddr (wr_awaddr),
    .wr_bvalid (wr_bvalid),
    .wr_bready (wr_bready),
    .wr_bid    (wr_bid)
);
