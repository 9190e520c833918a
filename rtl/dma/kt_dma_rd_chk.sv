// Assertions and cover points for kt_dma_rd, attached by bind.
module kt_dma_rd_chk
  import kt_pkg::*;
#(
    parameter int DataW = KtChnDataW
) (
    input logic clk,
    input logic rst_n,

    input logic [KtTags-1:0] abort,
    input logic [KtTags-1:0] busy_tag,

    input logic                        req_valid,
    input logic                        req_ready,
    input logic         [ KtAddrW-1:0] req_addr,
    input logic         [KtBeatsW-1:0] req_beats,
    input kt_rd_route_t                req_route,
    input logic                        rsp_valid,
    input kt_rd_route_t                rsp_route,

    input logic                   err_valid,
    input logic                   err_ready,
    input logic     [ KtTagW-1:0] err_tag,
    input kt_code_e               err_code,
    input logic     [        7:0] err_detail,
    input logic     [KtAddrW-1:0] err_addr,
    input logic                   err_fatal,

    input logic                arvalid,
    input logic                arready,
    input logic [KtAxiIdW-1:0] arid,
    input logic [ KtAddrW-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic                rvalid,
    input logic                rready,
    input logic [KtAxiIdW-1:0] rid,
    input logic [         1:0] rresp,
    input logic                rlast
);

  localparam int BeatBytes = DataW / 8;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int Ids = 1 << KtAxiIdW;
  localparam logic [2:0] ArSize = BeatShift[2:0];

  logic [KtTags-1:0] abort_past;
  logic ar_taken;
  logic r_taken;
  logic r_final;
  logic crosses_page;
  logic [Ids-1:0] outstanding;
  logic [7:0] burst_len[Ids];
  logic [7:0] burst_beats[Ids];
  int outstanding_count;
  longint unsigned beats_in;
  longint unsigned beats_out;
  int unsigned pending_beats[kt_rd_route_t];  // requested and not yet delivered, by beat route

  assign ar_taken = arvalid && arready;
  assign r_taken = rvalid && rready;
  assign r_final = r_taken && outstanding[rid] && (rlast || (burst_beats[rid] == burst_len[rid]));
  assign crosses_page = int'(araddr[11:0]) + (int'(arlen) + 1) * BeatBytes > 4096;

  always_comb begin
    outstanding_count = 0;
    for (int i = 0; i < Ids; i++) begin
      outstanding_count += int'(outstanding[i]);
    end
  end

  // ID AND BEAT TRACKING
  always_ff @(posedge clk) begin
    abort_past <= abort;
  end

  // The scoreboard changes one associative array entry several times on one edge, which
  // needs blocking writes.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      beats_in <= 0;
      beats_out <= 0;
      pending_beats.delete();
    end else begin
      if (r_taken && outstanding[rid]) begin
        burst_beats[rid] <= burst_beats[rid] + 1'b1;
        beats_in <= beats_in + 1;
      end
      if (r_final) begin
        outstanding[rid] <= 1'b0;
      end
      if (ar_taken) begin
        outstanding[arid] <= 1'b1;
        burst_len[arid]   <= arlen;
        burst_beats[arid] <= '0;
      end
      if (req_valid && req_ready) begin
        automatic kt_rd_route_t route = req_route;
        for (int b = 0; b < int'(req_beats); b++) begin
          pending_beats[route] = pending_beats.exists(route) ? pending_beats[route] + 1 : 1;
          route.beat = route.beat + 1'b1;
        end
      end
      if (rsp_valid) begin
        beats_out <= beats_out + 1;
        a_rsp_requested :
        assert (pending_beats.exists(rsp_route) && pending_beats[rsp_route] != 0)
        else
          $error(
              "beat delivered twice or never requested: tag %0d dst %0d tile %0d row %0d beat %0d",
              rsp_route.tag,
              rsp_route.dst,
              rsp_route.tile,
              rsp_route.row,
              rsp_route.beat
          );
        if (pending_beats.exists(rsp_route) && pending_beats[rsp_route] != 0) begin
          pending_beats[rsp_route] = pending_beats[rsp_route] - 1;
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  default clocking @(posedge clk);
  endclocking

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |=> !arvalid && !rready && !rsp_valid && !err_valid && !req_ready);

  default disable iff (!rst_n);

  // ADDRESS CHANNEL
  a_ar_known :
  assert property (!$isunknown(arvalid) && (!arvalid || !$isunknown({arid, araddr, arlen})));

  a_ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen}));

  a_ar_fixed :
  assert property (arvalid |-> arsize == ArSize && arburst == 2'b01 && arcache == 4'b0011 &&
                   arprot == 3'b000);

  a_ar_aligned :
  assert property (arvalid |-> araddr[BeatShift-1:0] == '0);

  a_ar_page :
  assert property (arvalid |-> !crosses_page);

  a_ar_id_free :
  assert property (ar_taken |-> !outstanding[arid]);

  a_outstanding :
  assert property (outstanding_count <= Ids);

  // READ DATA CHANNEL
  a_rready :
  assert property ($past(rst_n) |-> rready);

  a_rsp_known :
  assert property (!$isunknown(rsp_valid));

  // The response stage sits two edges behind the R handshake.
  a_rsp_from_beat :
  assert property (rsp_valid |-> $past(r_taken, 2));

  a_rsp_not_aborted :
  assert property (rsp_valid |-> !abort_past[rsp_route.tag]);

  a_beats_conserved :
  assert property (beats_out <= beats_in);

  // REQUESTS
  a_req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_beats, req_route}
  ));

  a_req_legal :
  assert property (req_valid |-> req_beats >= 1 && req_beats <= 256 &&
                   req_addr[BeatShift-1:0] == '0);

  a_req_busy :
  assert property (req_valid && req_ready && !abort[req_route.tag] |=> busy_tag[$past(
      req_route.tag
  )]);

  // ERROR EVENTS
  a_err_held :
  assert property (err_valid && !err_ready |=> err_valid && $stable(
      {err_tag, err_code, err_detail, err_addr, err_fatal}
  ));

  a_err_code :
  assert property (err_valid && !err_fatal |->
                   (err_code == KT_CODE_ABORTED && err_detail >= 1 && err_detail <= 3) ||
                   (err_code == KT_CODE_SEQUENCE_ERROR && err_detail >= 1 && err_detail <= 2));

  // COVERAGE
  c_all_ids :
  cover property (outstanding_count == Ids);

  c_split :
  cover property (req_valid && req_ready &&
                  int'(req_addr[11:0]) + int'(req_beats) * BeatBytes > 4096);

  c_id_reused :
  cover property (r_final ##[1:4] ar_taken && arid == $past(rid));

  c_abort_drop :
  cover property (r_taken ##2 abort != '0 && !rsp_valid);

  c_slverr_beat :
  cover property (r_taken && rresp == 2'b10);

  c_decerr_beat :
  cover property (r_taken && rresp == 2'b11);

  c_error_event :
  cover property (err_valid && err_ready && !err_fatal);

  c_fatal_event :
  cover property (err_valid && err_ready && err_fatal);

endmodule
