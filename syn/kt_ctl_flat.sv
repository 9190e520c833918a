// The register block and job queue with flat ports, so that they can be synthesized as a unit.
module kt_ctl_flat
  import kt_pkg::*;
#(
    parameter bit HasIdft     = 1'b1,
    parameter bit HasPrecoder = 1'b1,
    parameter int GramLanes   = 256
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          apb_psel,
    input  logic                          apb_penable,
    input  logic                          apb_pwrite,
    input  logic         [          11:0] apb_paddr,
    input  logic         [          31:0] apb_pwdata,
    input  logic         [           3:0] apb_pstrb,
    output logic         [          31:0] apb_prdata,
    output logic                          apb_pready,
    output logic                          apb_pslverr,
    output logic                          irq,
    output logic                          desc_req_valid,
    input  logic                          desc_req_ready,
    output logic         [   KtAddrW-1:0] desc_req_addr,
    output logic         [  KtBeatsW-1:0] desc_req_beats,
    output kt_rd_route_t                  desc_req_route,
    input  logic                          desc_rsp_valid,
    input  logic         [KtChnDataW-1:0] desc_rsp_data,
    input  kt_rd_route_t                  desc_rsp_route,
    output kt_ctx_t      [    KtTags-1:0] ctx_table,
    output logic         [    KtTags-1:0] ctx_valid,
    output logic         [    KtTags-1:0] ctx_abort,
    output kt_job_err_t  [    KtTags-1:0] ctx_err,
    output logic                          ctx_halted,
    output logic                          fetch_job_valid,
    input  logic                          fetch_job_ready,
    output logic         [    KtTagW-1:0] fetch_job_tag,
    output logic                          fetch_job_no_data,
    output logic                          pack_job_valid,
    input  logic                          pack_job_ready,
    output logic         [    KtTagW-1:0] pack_job_tag,
    output logic                          pack_job_no_data,
    output logic         [          31:0] pack_job_cycles,
    input  logic                          err_chn_valid,
    output logic                          err_chn_ready,
    input  logic         [    KtTagW-1:0] err_chn_tag,
    input  kt_code_e                      err_chn_code,
    input  logic         [           7:0] err_chn_detail,
    input  logic         [   KtAddrW-1:0] err_chn_addr,
    input  logic                          err_chn_fatal,
    input  logic                          err_smp_valid,
    output logic                          err_smp_ready,
    input  logic         [    KtTagW-1:0] err_smp_tag,
    input  kt_code_e                      err_smp_code,
    input  logic         [           7:0] err_smp_detail,
    input  logic         [   KtAddrW-1:0] err_smp_addr,
    input  logic                          err_smp_fatal,
    input  logic                          err_wr_valid,
    output logic                          err_wr_ready,
    input  logic         [    KtTagW-1:0] err_wr_tag,
    input  kt_code_e                      err_wr_code,
    input  logic         [           7:0] err_wr_detail,
    input  logic         [   KtAddrW-1:0] err_wr_addr,
    input  logic                          err_wr_fatal,
    input  logic                          err_ingress_valid,
    output logic                          err_ingress_ready,
    input  logic         [    KtTagW-1:0] err_ingress_tag,
    input  kt_code_e                      err_ingress_code,
    input  logic         [           7:0] err_ingress_detail,
    input  logic         [   KtAddrW-1:0] err_ingress_addr,
    input  logic                          err_ingress_fatal,
    input  logic                          done_valid,
    input  logic         [    KtTagW-1:0] done_tag,
    input  kt_code_e                      done_code,
    input  logic         [           7:0] done_detail,
    input  logic                          done_status_failed,
    input  logic         [           7:0] done_status_detail,
    input  logic         [    KtTags-1:0] pipe_busy
);

  kt_regs_if regs_link ();
  kt_rd_if #(.DataW(KtChnDataW)) desc_link ();
  kt_ctx_if ctx_link ();
  kt_job_if fetch_link ();
  kt_job_if pack_link ();
  kt_err_if err_chn_link ();
  kt_err_if err_smp_link ();
  kt_err_if err_wr_link ();
  kt_err_if err_ingress_link ();
  kt_done_if done_link ();

  // DESCRIPTOR READS
  assign desc_req_valid = desc_link.req_valid;
  assign desc_req_addr = desc_link.req_addr;
  assign desc_req_beats = desc_link.req_beats;
  assign desc_req_route = desc_link.req_route;
  assign desc_link.req_ready = desc_req_ready;
  assign desc_link.rsp_valid = desc_rsp_valid;
  assign desc_link.rsp_data = desc_rsp_data;
  assign desc_link.rsp_route = desc_rsp_route;

  // CONTEXT
  assign ctx_table = ctx_link.ctx;
  assign ctx_valid = ctx_link.valid;
  assign ctx_abort = ctx_link.abort;
  assign ctx_err = ctx_link.err;
  assign ctx_halted = ctx_link.halted;

  // JOB STARTS
  assign fetch_job_valid = fetch_link.valid;
  assign fetch_job_tag = fetch_link.tag;
  assign fetch_job_no_data = fetch_link.no_data;
  assign fetch_link.ready = fetch_job_ready;
  assign pack_job_valid = pack_link.valid;
  assign pack_job_tag = pack_link.tag;
  assign pack_job_no_data = pack_link.no_data;
  assign pack_job_cycles = pack_link.cycles;
  assign pack_link.ready = pack_job_ready;

  // ERRORS
  assign err_chn_link.valid = err_chn_valid;
  assign err_chn_link.tag = err_chn_tag;
  assign err_chn_link.code = err_chn_code;
  assign err_chn_link.detail = err_chn_detail;
  assign err_chn_link.addr = err_chn_addr;
  assign err_chn_link.fatal = err_chn_fatal;
  assign err_chn_ready = err_chn_link.ready;
  assign err_smp_link.valid = err_smp_valid;
  assign err_smp_link.tag = err_smp_tag;
  assign err_smp_link.code = err_smp_code;
  assign err_smp_link.detail = err_smp_detail;
  assign err_smp_link.addr = err_smp_addr;
  assign err_smp_link.fatal = err_smp_fatal;
  assign err_smp_ready = err_smp_link.ready;
  assign err_wr_link.valid = err_wr_valid;
  assign err_wr_link.tag = err_wr_tag;
  assign err_wr_link.code = err_wr_code;
  assign err_wr_link.detail = err_wr_detail;
  assign err_wr_link.addr = err_wr_addr;
  assign err_wr_link.fatal = err_wr_fatal;
  assign err_wr_ready = err_wr_link.ready;
  assign err_ingress_link.valid = err_ingress_valid;
  assign err_ingress_link.tag = err_ingress_tag;
  assign err_ingress_link.code = err_ingress_code;
  assign err_ingress_link.detail = err_ingress_detail;
  assign err_ingress_link.addr = err_ingress_addr;
  assign err_ingress_link.fatal = err_ingress_fatal;
  assign err_ingress_ready = err_ingress_link.ready;

  // DONE
  assign done_link.valid = done_valid;
  assign done_link.tag = done_tag;
  assign done_link.code = done_code;
  assign done_link.detail = done_detail;
  assign done_link.status_failed = done_status_failed;
  assign done_link.status_detail = done_status_detail;

  kt_regs #(
      .HasIdft    (HasIdft),
      .HasPrecoder(HasPrecoder),
      .GramLanes  (GramLanes)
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
      .HasIdft    (HasIdft),
      .HasPrecoder(HasPrecoder)
  ) u_job_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (regs_link.queue),
      .desc_rd    (desc_link.client),
      .ctx        (ctx_link.owner),
      .fetch_job  (fetch_link.src),
      .pack_job   (pack_link.src),
      .err_chn    (err_chn_link.dst),
      .err_smp    (err_smp_link.dst),
      .err_wr     (err_wr_link.dst),
      .err_ingress(err_ingress_link.dst),
      .done       (done_link.dst),
      .pipe_busy  (pipe_busy)
  );

endmodule
