// Assertions and cover points for kt_dma_rd, attached by bind.
module kt_dma_rd_chk
  import kt_pkg::*;
#(
    parameter int DataW = KtChnDataW,
    parameter int IdW   = KtAxiIdW
) (
    input logic clk,
    input logic rst_n,

    input logic [    KtTags-1:0] abort,
    input logic [KtTimeoutW-1:0] timeout,
    input logic [KtTags-1:0] busy_tag,

    input logic                        req_valid,
    input logic                        req_ready,
    input logic         [ KtAddrW-1:0] req_addr,
    input logic         [KtBeatsW-1:0] req_beats,
    input kt_rd_route_t                req_route,
    input logic                        rsp_valid,
    input logic         [   DataW-1:0] rsp_data,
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
    input logic [     IdW-1:0] arid,
    input logic [ KtAddrW-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic                rvalid,
    input logic                rready,
    input logic [     IdW-1:0] rid,
    input logic [   DataW-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  localparam int BeatBytes = DataW / 8;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int Ids = 1 << IdW;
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
  // A burst stays outstanding until its RLAST, also when its final beat came without one.
  assign r_final = r_taken && outstanding[rid] && rlast;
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

  // BURST MODEL
  // Each address continues its request, so a burst's route is the request's route advanced by the
  // beats of the bursts ahead of it. Quiet time runs from the offered address, its handshake and
  // each beat. The manager restarts its timer a cycle after a beat, so a burst quiet for TIMEOUT
  // cycles may have timed out and one quiet for TIMEOUT + 1 has. A change of TIMEOUT leaves the
  // bursts in flight unjudged.
  localparam int QuietW = KtTimeoutW + 1;

  logic [KtAddrW-1:0] next_addr;
  kt_rd_route_t next_route;
  logic [KtBeatsW-1:0] next_left;  // beats of the request not yet in an address
  logic [KtBeatsW-1:0] left_after;  // once this cycle's address is counted
  logic request_aborted;
  logic ar_offered;  // offered in an earlier cycle and still waiting
  logic ar_new;
  kt_rd_route_t ar_route_held;
  logic [QuietW-1:0] ar_quiet_held;
  logic ar_exact_held;
  kt_rd_route_t ar_route;
  logic [QuietW-1:0] ar_quiet;  // cycles since allocation, this one included
  logic ar_exact;
  logic ar_late;
  logic [KtTimeoutW-1:0] timeout_past;
  logic timeout_changed;
  logic [QuietW-1:0] quiet_limit;
  kt_rd_route_t burst_route[Ids];
  logic [QuietW-1:0] burst_quiet[Ids];
  logic [Ids-1:0] burst_failed;
  logic [Ids-1:0] burst_slow;  // may have timed out
  logic [Ids-1:0] burst_late;  // has timed out
  logic [Ids-1:0] burst_exact;  // TIMEOUT unchanged since the address
  logic [Ids-1:0] slow_now;
  logic [Ids-1:0] late_now;
  logic r_burst;
  logic r_clean;
  kt_rd_route_t r_route;
  logic expect_valid;  // the beat taken two cycles ago may be delivered
  logic expect_sure;  // and must be, unless its job is aborted
  logic expect_late;  // and must not be
  kt_rd_route_t expect_route;
  logic [DataW-1:0] expect_data;
  logic expect_deliver;  // the beat reaches the response register
  logic expect_due;

  assign quiet_limit = QuietW'(timeout);
  assign left_after = ar_new ? next_left - KtBeatsW'(int'(arlen) + 1) : next_left;
  assign timeout_changed = timeout != timeout_past;
  assign ar_new = arvalid && !ar_offered;
  assign ar_route = ar_offered ? ar_route_held : next_route;
  assign ar_quiet = ar_offered ? ar_quiet_held : QuietW'(1);
  assign ar_exact = (ar_offered ? ar_exact_held : 1'b1) && !timeout_changed;
  assign ar_late = ar_quiet > quiet_limit;

  for (genvar i = 0; i < Ids; i++) begin : g_quiet
    assign slow_now[i] = burst_slow[i] || burst_quiet[i] >= quiet_limit;
    assign late_now[i] = burst_late[i] || (burst_exact[i] && burst_quiet[i] > quiet_limit);
  end

  assign r_burst = r_taken && outstanding[rid];
  assign expect_deliver = expect_valid && !abort[expect_route.tag];
  assign expect_due = expect_sure && !abort[expect_route.tag];
  assign r_clean = !burst_failed[rid] && !rresp[1] &&
      (rlast == (burst_beats[rid] == burst_len[rid]));

  always_comb begin
    r_route = burst_route[rid];
    r_route.beat = burst_route[rid].beat + 6'(burst_beats[rid]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_left <= '0;
      request_aborted <= 1'b0;
      ar_offered <= 1'b0;
      timeout_past <= timeout;
      expect_valid <= 1'b0;
      expect_sure <= 1'b0;
      expect_late <= 1'b0;
    end else begin
      timeout_past <= timeout;
      if (req_valid && req_ready) begin
        next_addr <= req_addr;
        next_route <= req_route;
        next_left <= req_beats;
        request_aborted <= abort[req_route.tag];
      end else begin
        next_left <= left_after;
        if (ar_new) begin
          next_addr <= next_addr + (KtAddrW'(arlen) + 1'b1) * KtAddrW'(BeatBytes);
          next_route.beat <= next_route.beat + 6'(int'(arlen) + 1);
        end
        if (abort[next_route.tag]) begin
          request_aborted <= 1'b1;
        end
      end
      ar_offered <= arvalid && !arready;
      if (arvalid) begin
        ar_route_held <= ar_route;
        ar_quiet_held <= (ar_quiet == '1) ? ar_quiet : ar_quiet + 1'b1;
        ar_exact_held <= ar_exact;
      end
      expect_valid <= r_burst && r_clean && !late_now[rid];
      expect_sure <= r_burst && r_clean && !slow_now[rid] && burst_exact[rid] && !timeout_changed;
      expect_late <= r_burst && late_now[rid];
      expect_route <= r_route;
      expect_data <= rdata;
    end
  end

  for (genvar i = 0; i < Ids; i++) begin : g_burst
    logic beat;

    assign beat = r_burst && rid == IdW'(i);

    always_ff @(posedge clk) begin
      if (ar_taken && arid == IdW'(i)) begin
        burst_route[i] <= ar_route;
        burst_quiet[i] <= QuietW'(1);
        burst_failed[i] <= 1'b0;
        burst_slow[i] <= ar_late;
        burst_late[i] <= ar_late && ar_exact;
        burst_exact[i] <= ar_exact;
      end else begin
        burst_quiet[i] <= beat ? QuietW'(1) :
            (burst_quiet[i] == '1) ? burst_quiet[i] : burst_quiet[i] + 1'b1;
        burst_slow[i] <= slow_now[i] || timeout_changed;
        burst_late[i] <= late_now[i];
        burst_exact[i] <= burst_exact[i] && !timeout_changed;
        if (beat && !r_clean) begin
          burst_failed[i] <= 1'b1;
        end
      end
    end
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |=> !arvalid && !rready && !rsp_valid && !err_valid && !req_ready);

  default disable iff (!rst_n || reset_edge);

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

  // BURSTS
  a_ar_continues :
  assert property (ar_new |-> araddr == next_addr && int'(arlen) < int'(next_left));

  a_request_issued :
  assert property (req_valid && req_ready |-> left_after == '0 || request_aborted);

  a_rsp_expected :
  assert property (rsp_valid |-> $past(
      expect_deliver
  ) && rsp_route == $past(
      expect_route
  ) && rsp_data == $past(
      expect_data
  ));

  a_beat_delivered :
  assert property (expect_due |=> rsp_valid);

  a_late_dropped :
  assert property (expect_late |=> !rsp_valid);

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
