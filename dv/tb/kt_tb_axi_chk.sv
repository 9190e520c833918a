// AXI4 protocol checkers on the three manager ports of kt_mud.
module kt_tb_axi_chk #(
    parameter bit RREADY_ALWAYS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic          smp_arvalid,
    input logic          smp_arready,
    input logic [   3:0] smp_arid,
    input logic [  39:0] smp_araddr,
    input logic [   7:0] smp_arlen,
    input logic [   2:0] smp_arsize,
    input logic [   1:0] smp_arburst,
    input logic [   3:0] smp_arcache,
    input logic [   2:0] smp_arprot,
    input logic          smp_rvalid,
    input logic          smp_rready,
    input logic [   3:0] smp_rid,
    input logic [1023:0] smp_rdata,
    input logic [   1:0] smp_rresp,
    input logic          smp_rlast,

    input logic         chn_arvalid,
    input logic         chn_arready,
    input logic [  3:0] chn_arid,
    input logic [ 39:0] chn_araddr,
    input logic [  7:0] chn_arlen,
    input logic [  2:0] chn_arsize,
    input logic [  1:0] chn_arburst,
    input logic [  3:0] chn_arcache,
    input logic [  2:0] chn_arprot,
    input logic         chn_rvalid,
    input logic         chn_rready,
    input logic [  3:0] chn_rid,
    input logic [511:0] chn_rdata,
    input logic [  1:0] chn_rresp,
    input logic         chn_rlast,

    input logic         wr_awvalid,
    input logic         wr_awready,
    input logic [  3:0] wr_awid,
    input logic [ 39:0] wr_awaddr,
    input logic [  7:0] wr_awlen,
    input logic [  2:0] wr_awsize,
    input logic [  1:0] wr_awburst,
    input logic [  3:0] wr_awcache,
    input logic [  2:0] wr_awprot,
    input logic         wr_wvalid,
    input logic         wr_wready,
    input logic [511:0] wr_wdata,
    input logic [ 63:0] wr_wstrb,
    input logic         wr_wlast,
    input logic         wr_bvalid,
    input logic         wr_bready,
    input logic [  3:0] wr_bid,
    input logic [  1:0] wr_bresp
);

  kt_tb_axi_rd_chk #(
      .NAME("smp"),
      .DATA_W(1024),
      .SIZE(3'b111),
      .RREADY_ALWAYS(RREADY_ALWAYS)
  ) u_smp (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(smp_arvalid),
      .arready(smp_arready),
      .arid   (smp_arid),
      .araddr (smp_araddr),
      .arlen  (smp_arlen),
      .arsize (smp_arsize),
      .arburst(smp_arburst),
      .arcache(smp_arcache),
      .arprot (smp_arprot),
      .rvalid (smp_rvalid),
      .rready (smp_rready),
      .rid    (smp_rid),
      .rdata  (smp_rdata),
      .rresp  (smp_rresp),
      .rlast  (smp_rlast)
  );

  kt_tb_axi_rd_chk #(
      .NAME("chn"),
      .DATA_W(512),
      .SIZE(3'b110),
      .RREADY_ALWAYS(RREADY_ALWAYS)
  ) u_chn (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(chn_arvalid),
      .arready(chn_arready),
      .arid   (chn_arid),
      .araddr (chn_araddr),
      .arlen  (chn_arlen),
      .arsize (chn_arsize),
      .arburst(chn_arburst),
      .arcache(chn_arcache),
      .arprot (chn_arprot),
      .rvalid (chn_rvalid),
      .rready (chn_rready),
      .rid    (chn_rid),
      .rdata  (chn_rdata),
      .rresp  (chn_rresp),
      .rlast  (chn_rlast)
  );

  kt_tb_axi_wr_chk #(
      .NAME  ("wr"),
      .DATA_W(512),
      .SIZE  (3'b110)
  ) u_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(wr_awvalid),
      .awready(wr_awready),
      .awid   (wr_awid),
      .awaddr (wr_awaddr),
      .awlen  (wr_awlen),
      .awsize (wr_awsize),
      .awburst(wr_awburst),
      .awcache(wr_awcache),
      .awprot (wr_awprot),
      .wvalid (wr_wvalid),
      .wready (wr_wready),
      .wdata  (wr_wdata),
      .wstrb  (wr_wstrb),
      .wlast  (wr_wlast),
      .bvalid (wr_bvalid),
      .bready (wr_bready),
      .bid    (wr_bid),
      .bresp  (wr_bresp)
  );
endmodule
