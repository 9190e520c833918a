// The tile fetch and the two read arbiters with flat ports, so that they can be synthesized as a unit.
module kt_fetch_flat
  import kt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  kt_ctx_t      [    KtTags-1:0] ctx_table,
    input  logic         [    KtTags-1:0] ctx_abort,
    input  logic                          job_valid,
    output logic                          job_ready,
    input  logic         [    KtTagW-1:0] job_tag,
    input  logic                          job_no_data,
    output logic                          tile_valid,
    output logic         [    KtTagW-1:0] tile_tag,
    output logic         [     KtRbW-1:0] tile_index,
    output logic                          tile_last,
    output logic                          tile_upper,
    input  logic                          tile_ready,
    input  logic                          desc_req_valid,
    output logic                          desc_req_ready,
    input  logic         [   KtAddrW-1:0] desc_req_addr,
    input  logic         [  KtBeatsW-1:0] desc_req_beats,
    input  kt_rd_route_t                  desc_req_route,
    output logic                          desc_rsp_valid,
    output logic         [KtChnDataW-1:0] desc_rsp_data,
    output kt_rd_route_t                  desc_rsp_route,
    output logic                          chn_tile_rsp_valid,
    output logic         [KtChnDataW-1:0] chn_tile_rsp_data,
    output kt_rd_route_t                  chn_tile_rsp_route,
    output logic                          chn_req_valid,
    input  logic                          chn_req_ready,
    output logic         [   KtAddrW-1:0] chn_req_addr,
    output logic         [  KtBeatsW-1:0] chn_req_beats,
    output kt_rd_route_t                  chn_req_route,
    input  logic                          chn_rsp_valid,
    input  logic         [KtChnDataW-1:0] chn_rsp_data,
    input  kt_rd_route_t                  chn_rsp_route,
    input  logic                          scratch_req_valid,
    output logic                          scratch_req_ready,
    input  logic         [   KtAddrW-1:0] scratch_req_addr,
    input  logic         [  KtBeatsW-1:0] scratch_req_beats,
    input  kt_rd_route_t                  scratch_req_route,
    output logic                          scratch_rsp_valid,
    output logic         [KtSmpDataW-1:0] scratch_rsp_data,
    output kt_rd_route_t                  scratch_rsp_route,
    output logic                          smp_tile_rsp_valid,
    output logic         [KtSmpDataW-1:0] smp_tile_rsp_data,
    output kt_rd_route_t                  smp_tile_rsp_route,
    output logic                          smp_req_valid,
    input  logic                          smp_req_ready,
    output logic         [   KtAddrW-1:0] smp_req_addr,
    output logic         [  KtBeatsW-1:0] smp_req_beats,
    output kt_rd_route_t                  smp_req_route,
    input  logic                          smp_rsp_valid,
    input  logic         [KtSmpDataW-1:0] smp_rsp_data,
    input  kt_rd_route_t                  smp_rsp_route,
    output logic         [    KtTags-1:0] busy_tag
);

  kt_ctx_if ctx_link ();
  kt_job_if job_link ();
  kt_tile_if tile_link ();
  kt_rd_if #(.DataW(KtChnDataW)) rd_desc ();
  kt_rd_if #(.DataW(KtChnDataW)) rd_chn_tile ();
  kt_rd_if #(.DataW(KtChnDataW)) rd_chn ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_scratch ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_smp_tile ();
  kt_rd_if #(.DataW(KtSmpDataW)) rd_smp ();

  // CONTEXT
  assign ctx_link.ctx = ctx_table;
  assign ctx_link.valid = '1;
  assign ctx_link.abort = ctx_abort;
  assign ctx_link.err = '0;
  assign ctx_link.halted = 1'b0;

  // JOB AND TILE
  assign job_link.valid = job_valid;
  assign job_link.tag = job_tag;
  assign job_link.no_data = job_no_data;
  assign job_ready = job_link.ready;

  assign tile_valid = tile_link.valid;
  assign tile_tag = tile_link.tag;
  assign tile_index = tile_link.tile;
  assign tile_last = tile_link.last;
  assign tile_upper = tile_link.upper;
  assign tile_link.ready = tile_ready;

  // DESCRIPTOR READS
  assign rd_desc.req_valid = desc_req_valid;
  assign rd_desc.req_addr = desc_req_addr;
  assign rd_desc.req_beats = desc_req_beats;
  assign rd_desc.req_route = desc_req_route;
  assign desc_req_ready = rd_desc.req_ready;
  assign desc_rsp_valid = rd_desc.rsp_valid;
  assign desc_rsp_data = rd_desc.rsp_data;
  assign desc_rsp_route = rd_desc.rsp_route;

  // CHANNEL BEATS TO INGRESS
  assign chn_tile_rsp_valid = rd_chn_tile.rsp_valid;
  assign chn_tile_rsp_data = rd_chn_tile.rsp_data;
  assign chn_tile_rsp_route = rd_chn_tile.rsp_route;

  // CHANNEL READ MANAGER
  assign chn_req_valid = rd_chn.req_valid;
  assign chn_req_addr = rd_chn.req_addr;
  assign chn_req_beats = rd_chn.req_beats;
  assign chn_req_route = rd_chn.req_route;
  assign rd_chn.req_ready = chn_req_ready;
  assign rd_chn.rsp_valid = chn_rsp_valid;
  assign rd_chn.rsp_data = chn_rsp_data;
  assign rd_chn.rsp_route = chn_rsp_route;

  // SCRATCH READS
  assign rd_scratch.req_valid = scratch_req_valid;
  assign rd_scratch.req_addr = scratch_req_addr;
  assign rd_scratch.req_beats = scratch_req_beats;
  assign rd_scratch.req_route = scratch_req_route;
  assign scratch_req_ready = rd_scratch.req_ready;
  assign scratch_rsp_valid = rd_scratch.rsp_valid;
  assign scratch_rsp_data = rd_scratch.rsp_data;
  assign scratch_rsp_route = rd_scratch.rsp_route;

  // SAMPLE BEATS TO INGRESS
  assign smp_tile_rsp_valid = rd_smp_tile.rsp_valid;
  assign smp_tile_rsp_data = rd_smp_tile.rsp_data;
  assign smp_tile_rsp_route = rd_smp_tile.rsp_route;

  // SAMPLE READ MANAGER
  assign smp_req_valid = rd_smp.req_valid;
  assign smp_req_addr = rd_smp.req_addr;
  assign smp_req_beats = rd_smp.req_beats;
  assign smp_req_route = rd_smp.req_route;
  assign rd_smp.req_ready = smp_req_ready;
  assign rd_smp.rsp_valid = smp_rsp_valid;
  assign rd_smp.rsp_data = smp_rsp_data;
  assign rd_smp.rsp_route = smp_rsp_route;

  // FETCH AND ARBITERS
  kt_tile_fetch u_tile_fetch (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx_link.user),
      .job     (job_link.dst),
      .tile    (tile_link.src),
      .chn_rd  (rd_chn_tile.requester),
      .smp_rd  (rd_smp_tile.requester),
      .busy_tag(busy_tag)
  );

  kt_rd_arb u_chn_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (rd_desc.manager),
      .second(rd_chn_tile.manager),
      .merged(rd_chn.client)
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

endmodule
