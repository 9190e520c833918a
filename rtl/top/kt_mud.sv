// Keatite-MUD soft-output massive-MIMO uplink detector.
module kt_mud
  import kt_pkg::*;
#(
    parameter bit KT_HAS_IDFT     = 1'b1,
    parameter bit KT_HAS_PRECODER = 1'b1,
    parameter int KT_GRAM_LANES   = 256
) (
    input logic clk,
    input logic rst_n,

    // APB4 REGISTERS
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // SAMPLE READ PORT
    output logic                  smp_arvalid,
    input  logic                  smp_arready,
    output logic [  KtAxiIdW-1:0] smp_arid,
    output logic [   KtAddrW-1:0] smp_araddr,
    output logic [           7:0] smp_arlen,
    output logic [           2:0] smp_arsize,
    output logic [           1:0] smp_arburst,
    output logic [           3:0] smp_arcache,
    output logic [           2:0] smp_arprot,
    input  logic                  smp_rvalid,
    output logic                  smp_rready,
    input  logic [  KtAxiIdW-1:0] smp_rid,
    input  logic [KtSmpDataW-1:0] smp_rdata,
    input  logic [           1:0] smp_rresp,
    input  logic                  smp_rlast,

    // CHANNEL AND DESCRIPTOR READ PORT
    output logic                  chn_arvalid,
    input  logic                  chn_arready,
    output logic [  KtAxiIdW-1:0] chn_arid,
    output logic [   KtAddrW-1:0] chn_araddr,
    output logic [           7:0] chn_arlen,
    output logic [           2:0] chn_arsize,
    output logic [           1:0] chn_arburst,
    output logic [           3:0] chn_arcache,
    output logic [           2:0] chn_arprot,
    input  logic                  chn_rvalid,
    output logic                  chn_rready,
    input  logic [  KtAxiIdW-1:0] chn_rid,
    input  logic [KtChnDataW-1:0] chn_rdata,
    input  logic [           1:0] chn_rresp,
    input  logic                  chn_rlast,

    // WRITE PORT
    output logic                   wr_awvalid,
    input  logic                   wr_awready,
    output logic [   KtAxiIdW-1:0] wr_awid,
    output logic [    KtAddrW-1:0] wr_awaddr,
    output logic [            7:0] wr_awlen,
    output logic [            2:0] wr_awsize,
    output logic [            1:0] wr_awburst,
    output logic [            3:0] wr_awcache,
    output logic [            2:0] wr_awprot,
    output logic                   wr_wvalid,
    input  logic                   wr_wready,
    output logic [  KtWrDataW-1:0] wr_wdata,
    output logic [KtWrDataW/8-1:0] wr_wstrb,
    output logic                   wr_wlast,
    input  logic                   wr_bvalid,
    output logic                   wr_bready,
    input  logic [   KtAxiIdW-1:0] wr_bid,
    input  logic [            1:0] wr_bresp,

    output logic irq
);

  // INTERNAL LINKS
  kt_regs_if regs_link ();
  kt_ctx_if ctx_link ();
  kt_job_if fetch_job ();
  kt_job_if pack_job ();
  kt_done_if done_link ();
  kt_err_if err_chn ();
  kt_err_if err_smp ();
  kt_err_if err_wr ();
  kt_err_if err_ingress ();
  kt_rd_if #(.DataW(KtChnDataW)) rd_desc ();
  kt_rd_if #(.DataW(KtChnDataW)) rd_chn_tile ();
  kt_rd_if #(.DataW(KtChnDataW)) rd_chn ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_smp_tile ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_scratch ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_smp ();
  kt_wr_if wr_link ();
  kt_tile_if tile_link ();
  kt_sc_if sc_ingress ();
  kt_sc_if sc_link ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) gram_link ();
  kt_mat_if #(.InfoT(kt_gram_info_t)) chol_req ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) chol_rsp ();
  kt_step_if step_req ();
  kt_mat_if #(.InfoT(kt_step_rsp_t)) step_rsp ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme_sched ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) sme_link ();
  kt_re_if re_link ();
  kt_re_if re_pass ();
  kt_re_if demap_in_link ();
  kt_llr_if llr_link ();
  kt_stat_if stat_link ();
  kt_dfts_if dfts_link ();
  kt_hold_if hold_link ();
  kt_prec_if prec_link ();

  // tokens held per job tag, by unit
  logic [KtTags-1:0] busy_fetch;
  logic [KtTags-1:0] busy_chn;
  logic [KtTags-1:0] busy_smp;
  logic [KtTags-1:0] busy_ingress;
  logic [KtTags-1:0] busy_gram;
  logic [KtTags-1:0] busy_sched;
  logic [KtTags-1:0] busy_sme;
  logic [KtTags-1:0] busy_demap;
  logic [KtTags-1:0] busy_pass;
  logic [KtTags-1:0] busy_precoder;
  logic [KtTags-1:0] pipe_busy;

  assign pipe_busy = busy_fetch | busy_chn | busy_smp | busy_ingress | busy_gram | busy_sched | busy_sme |
      busy_demap | busy_pass | busy_precoder;

  // REGISTERS AND JOB QUEUE
  kt_regs #(
      .HasIdft    (KT_HAS_IDFT),
      .HasPrecoder(KT_HAS_PRECODER),
      .GramLanes  (KT_GRAM_LANES)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .regs       (regs_link.regs),
      .irq        (irq)
  );

  kt_job_queue #(
      .HasIdft    (KT_HAS_IDFT),
      .HasPrecoder(KT_HAS_PRECODER)
  ) u_job_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (regs_link.queue),
      .desc_rd    (rd_desc.client),
      .ctx        (ctx_link.owner),
      .fetch_job  (fetch_job.src),
      .pack_job   (pack_job.src),
      .err_chn    (err_chn.dst),
      .err_smp    (err_smp.dst),
      .err_wr     (err_wr.dst),
      .err_ingress(err_ingress.dst),
      .done       (done_link.dst),
      .pipe_busy  (pipe_busy)
  );

  // TILE DMA
  kt_tile_fetch u_tile_fetch (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .job     (fetch_job.dst),
      .tile    (tile_link.src),
      .chn_rd  (rd_chn_tile.requester),
      .smp_rd  (rd_smp_tile.requester),
      .busy_tag(busy_fetch)
  );

  kt_rd_arb u_chn_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (rd_desc.manager),
      .second(rd_chn_tile.manager),
      .merged(rd_chn.client)
  );

  kt_dma_rd #(
      .DataW(KtChnDataW)
  ) u_dma_chn (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .timeout (regs_link.timeout),
      .req     (rd_chn.manager),
      .err     (err_chn.src),
      .busy_tag(busy_chn),
      .arvalid (chn_arvalid),
      .arready (chn_arready),
      .arid    (chn_arid),
      .araddr  (chn_araddr),
      .arlen   (chn_arlen),
      .arsize  (chn_arsize),
      .arburst (chn_arburst),
      .arcache (chn_arcache),
      .arprot  (chn_arprot),
      .rvalid  (chn_rvalid),
      .rready  (chn_rready),
      .rid     (chn_rid),
      .rdata   (chn_rdata),
      .rresp   (chn_rresp),
      .rlast   (chn_rlast)
  );

  kt_dma_rd #(
      .DataW(KtSmpDataW)
  ) u_dma_smp (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .timeout (regs_link.timeout),
      .req     (rd_smp.manager),
      .err     (err_smp.src),
      .busy_tag(busy_smp),
      .arvalid (smp_arvalid),
      .arready (smp_arready),
      .arid    (smp_arid),
      .araddr  (smp_araddr),
      .arlen   (smp_arlen),
      .arsize  (smp_arsize),
      .arburst (smp_arburst),
      .arcache (smp_arcache),
      .arprot  (smp_arprot),
      .rvalid  (smp_rvalid),
      .rready  (smp_rready),
      .rid     (smp_rid),
      .rdata   (smp_rdata),
      .rresp   (smp_rresp),
      .rlast   (smp_rlast)
  );

  kt_dma_wr u_dma_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .timeout(regs_link.timeout),
      .req    (wr_link.manager),
      .err    (err_wr.src),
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

  // INGRESS AND GRAM ARRAY
  kt_ingress u_ingress (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .tile    (tile_link.dst),
      .chn_rsp (rd_chn_tile.sink),
      .smp_rsp (rd_smp_tile.sink),
      .sc      (sc_ingress.src),
      .err     (err_ingress.src),
      .busy_tag(busy_ingress)
  );

  kt_gram #(
      .Lanes(KT_GRAM_LANES)
  ) u_gram (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .sc      (sc_link.dst),
      .mat     (gram_link.src),
      .busy_tag(busy_gram)
  );

  // SCHEDULER, CHOLESKY AND SMALL-MATRIX ENGINES
  kt_bp_sched #(
      .HasIdft(KT_HAS_IDFT)
  ) u_bp_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx_link.user),
      .gram     (gram_link.dst),
      .chol_req (chol_req.src),
      .chol_rsp (chol_rsp.dst),
      .step_req (step_req.src),
      .step_rsp (step_rsp.dst),
      .sme      (sme_sched.src),
      .pass_hold(hold_link.sched),
      .busy_tag (busy_sched)
  );

  kt_chol u_chol (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (chol_req.dst),
      .rsp  (chol_rsp.src)
  );

  kt_sme_top u_sme (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .mat     (sme_link.dst),
      .re      (re_link.src),
      .stat    (stat_link.src),
      .step_req(step_req.dst),
      .step_rsp(step_rsp.src),
      .busy_tag(busy_sme)
  );

  // TRANSFORM PASS
  if (KT_HAS_IDFT) begin : g_idft
    kt_dfts_pass u_dfts_pass (
        .clk     (clk),
        .rst_n   (rst_n),
        .ctx     (ctx_link.user),
        .tap     (re_link.mon),
        .llr_tap (llr_link.mon),
        .link    (dfts_link.pass),
        .rd      (rd_scratch.client),
        .out     (re_pass.src),
        .hold    (hold_link.pass),
        .busy_tag(busy_pass)
    );

    kt_dfts_mux u_dfts_mux (
        .clk  (clk),
        .rst_n(rst_n),
        .pass (re_pass.dst),
        .sme  (re_link.dst),
        .out  (demap_in_link.src)
    );

    kt_rd_arb #(
        .FirstPriority(1'b1)
    ) u_smp_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .first (rd_scratch.manager),
        .second(rd_smp_tile.manager),
        .merged(rd_smp.client)
    );
  end else begin : g_no_idft
    assign busy_pass = '0;
    assign hold_link.done_valid = 1'b0;
    assign hold_link.done_tag = '0;
    assign dfts_link.sinr_valid = 1'b0;
    assign dfts_link.sinr_tag = '0;
    assign dfts_link.sinr_layer = '0;
    assign dfts_link.sinr_rho = '0;

    assign demap_in_link.valid = re_link.valid;
    assign demap_in_link.tag = re_link.tag;
    assign demap_in_link.sc = re_link.sc;
    assign demap_in_link.symbol = re_link.symbol;
    assign demap_in_link.job_last = re_link.job_last;
    assign demap_in_link.transform = re_link.transform;
    assign demap_in_link.lane = re_link.lane;
    assign re_link.ready = demap_in_link.ready;

    assign rd_smp.req_valid = rd_smp_tile.req_valid;
    assign rd_smp.req_addr = rd_smp_tile.req_addr;
    assign rd_smp.req_beats = rd_smp_tile.req_beats;
    assign rd_smp.req_route = rd_smp_tile.req_route;
    assign rd_smp_tile.req_ready = rd_smp.req_ready;
    assign rd_smp_tile.rsp_valid = rd_smp.rsp_valid;
    assign rd_smp_tile.rsp_data = rd_smp.rsp_data;
    assign rd_smp_tile.rsp_route = rd_smp.rsp_route;
  end

  // PRECODER EXPORT
  // H and the inverse of subcarrier 6 of every RB are taken from the links
  // into the Gram array and the small-matrix engine.
  if (KT_HAS_PRECODER) begin : g_precoder
    kt_sc_if prec_chan ();
    kt_mat_if #(.InfoT(kt_eq_info_t)) prec_inv ();

    logic              inv_start;
    logic [KtTagW-1:0] inv_start_tag;
    logic [ KtScW-1:0] inv_start_sc;
    logic [KtTags-1:0] busy_tap;
    logic [KtTags-1:0] busy_unit;

    kt_prec_chan_tap u_chan_tap (
        .clk          (clk),
        .rst_n        (rst_n),
        .ctx          (ctx_link.user),
        .up           (sc_ingress.dst),
        .gram         (sc_link.src),
        .prec         (prec_chan.src),
        .inv_start    (inv_start),
        .inv_start_tag(inv_start_tag),
        .inv_start_sc (inv_start_sc),
        .busy_tag     (busy_tap)
    );

    kt_prec_inv_tap u_inv_tap (
        .clk      (clk),
        .rst_n    (rst_n),
        .ctx      (ctx_link.user),
        .up       (sme_sched.dst),
        .sme      (sme_link.src),
        .prec     (prec_inv.src),
        .start    (inv_start),
        .start_tag(inv_start_tag),
        .start_sc (inv_start_sc)
    );

    kt_precoder u_precoder (
        .clk     (clk),
        .rst_n   (rst_n),
        .chan    (prec_chan.dst),
        .inv     (prec_inv.dst),
        .out     (prec_link.src),
        .drop_tag(ctx_link.abort),
        .busy_tag(busy_unit)
    );

    assign busy_precoder = busy_tap | busy_unit;
  end else begin : g_no_precoder
    assign sc_link.valid    = sc_ingress.valid;
    assign sc_link.flags    = sc_ingress.flags;
    assign sc_link.pair     = sc_ingress.pair;
    assign sc_link.last     = sc_ingress.last;
    assign sc_link.h        = sc_ingress.h;
    assign sc_link.y        = sc_ingress.y;
    assign sc_ingress.ready = sc_link.ready;

    assign sme_link.valid  = sme_sched.valid;
    assign sme_link.info   = sme_sched.info;
    assign sme_link.slot   = sme_sched.slot;
    assign sme_link.is_mf  = sme_sched.is_mf;
    assign sme_link.row    = sme_sched.row;
    assign sme_link.last   = sme_sched.last;
    assign sme_link.data   = sme_sched.data;
    assign sme_sched.ready = sme_link.ready;

    assign prec_link.valid = 1'b0;
    assign prec_link.tag   = '0;
    assign prec_link.rb    = '0;
    assign prec_link.line  = '0;
    assign prec_link.last  = 1'b0;
    assign prec_link.data  = '0;

    assign busy_precoder = '0;
  end

  // DEMAPPER AND PACKER
  kt_demap #(
      .HasIdft(KT_HAS_IDFT)
  ) u_demap (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .re      (demap_in_link.dst),
      .llr     (llr_link.src),
      .busy_tag(busy_demap)
  );

  kt_pack #(
      .HasIdft    (KT_HAS_IDFT),
      .HasPrecoder(KT_HAS_PRECODER)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx      (ctx_link.user),
      .job      (pack_job.dst),
      .llr      (llr_link.dst),
      .stat     (stat_link.dst),
      .prec     (prec_link.dst),
      .dfts     (dfts_link.packer),
      .wr       (wr_link.client),
      .done     (done_link.src),
      .pipe_busy(pipe_busy)
  );

  // apb_pprot is part of the APB4 port set and carries no meaning here
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
