// Checker binds for the shared primitives.
bind kt_fifo kt_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);

bind kt_skid kt_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);

bind kt_ram_sp kt_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind kt_ram_1r1w kt_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk(clk),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .wr_en(wr_en),
    .wr_addr(wr_addr)
);

bind kt_rsqrt kt_rsqrt_chk #(
    .TAG_WIDTH(TAG_WIDTH)
) u_rsqrt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .in_valid(in_valid),
    .in_tag(in_tag),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_tag(out_tag),
    .out_data(out_data)
);

bind kt_recip kt_recip_chk #(
    .TAG_WIDTH(TAG_WIDTH)
) u_recip_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .in_valid(in_valid),
    .in_tag(in_tag),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_tag(out_tag),
    .out_data(out_data)
);
