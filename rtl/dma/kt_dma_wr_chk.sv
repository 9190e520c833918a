// Assertions and cover points for kt_dma_wr, attached by bind.
module kt_dma_wr_chk
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic issue,  // a burst enters the write data order queue
    input logic [KtAxiIdW-1:0] issue_id,
    input logic w_order_ready,
    input logic [(1<<KtAxiIdW)-1:0] id_event,  // failures not yet taken
    input logic event_take,
    input logic [KtAxiIdW-1:0] event_id,

    input logic                          req_valid,
    input logic                          req_ready,
    input logic        [    KtAddrW-1:0] req_addr,
    input logic        [   KtBeatsW-1:0] req_beats,
    input logic        [     KtTagW-1:0] req_tag,
    input kt_wr_kind_e                   req_kind,
    input logic                          w_valid,
    input logic                          w_ready,
    input logic        [  KtWrDataW-1:0] w_data,
    input logic        [KtWrDataW/8-1:0] w_strb,
    input logic                          w_last,
    input logic                          b_valid,
    input logic        [     KtTagW-1:0] b_tag,
    input kt_wr_kind_e                   b_kind,
    input logic        [            7:0] b_detail,

    input logic                   err_valid,
    input logic                   err_ready,
    input logic     [ KtTagW-1:0] err_tag,
    input kt_code_e               err_code,
    input logic     [        7:0] err_detail,
    input logic     [KtAddrW-1:0] err_addr,
    input logic                   err_fatal,

    input logic                   awvalid,
    input logic                   awready,
    input logic [   KtAxiIdW-1:0] awid,
    input logic [    KtAddrW-1:0] awaddr,
    input logic [            7:0] awlen,
    input logic [            2:0] awsize,
    input logic [            1:0] awburst,
    input logic [            3:0] awcache,
    input logic [            2:0] awprot,
    input logic                   wvalid,
    input logic                   wready,
    input logic [  KtWrDataW-1:0] wdata,
    input logic [KtWrDataW/8-1:0] wstrb,
    input logic                   wlast,
    input logic                   bvalid,
    input logic                   bready,
    input logic [   KtAxiIdW-1:0] bid,
    input logic [            1:0] bresp
);

  localparam int BeatBytes = KtWrDataW / 8;
  localparam int PageBeats = 4096 / BeatBytes;
  localparam int Ids = 1 << KtAxiIdW;

  typedef struct {
    logic [KtAddrW-1:0] addr;
    int                 len;
  } burst_t;

  typedef struct {
    logic [KtWrDataW-1:0]   data;
    logic [KtWrDataW/8-1:0] strb;
  } beat_t;

  logic aw_taken;
  logic w_taken;
  logic client_taken;
  logic b_taken;
  logic [Ids-1:0] outstanding;
  int outstanding_count;
  burst_t expect_aw[$];  // split of every accepted request, in order
  int expect_w[$];  // burst lengths still to be sent on W
  int request_beats[$];  // beats of requests whose client data is incomplete
  beat_t client_beats[$];
  int w_beat;
  int client_beat;
  longint aw_count;
  longint w_bursts_begun;
  int open_requests[logic [KtTagW+$bits(kt_wr_kind_e)-1:0]];  // by tag and kind

  assign aw_taken = awvalid && awready;
  assign w_taken = wvalid && wready;
  assign client_taken = w_valid && w_ready;
  assign b_taken = bvalid && bready;

  always_comb begin
    outstanding_count = 0;
    for (int i = 0; i < Ids; i++) begin
      outstanding_count += int'(outstanding[i]);
    end
  end

  // REFERENCE SPLIT AND DATA ORDER
  // The open request count is read and written on one edge, which needs blocking writes.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      expect_aw.delete();
      expect_w.delete();
      request_beats.delete();
      client_beats.delete();
      open_requests.delete();
      w_beat <= 0;
      client_beat <= 0;
      aw_count <= 0;
      w_bursts_begun <= 0;
    end else begin
      if (req_valid && req_ready) begin
        automatic logic [KtAddrW-1:0] addr = req_addr;
        automatic int left = int'(req_beats);
        while (left != 0) begin
          automatic int room = PageBeats - int'(addr[11:6]);
          automatic int beats = (left < room) ? left : room;
          expect_aw.push_back('{addr: addr, len: beats - 1});
          expect_w.push_back(beats - 1);
          addr += KtAddrW'(unsigned'(beats * BeatBytes));
          left -= beats;
        end
        request_beats.push_back(int'(req_beats));
        open_requests[{req_tag, req_kind}] = open_requests.exists({req_tag, req_kind}) ?
            open_requests[{req_tag, req_kind}] + 1 : 1;
      end

      if (aw_taken) begin
        a_aw_expected :
        assert (expect_aw.size() != 0 && awaddr == expect_aw[0].addr &&
                int'(awlen) == expect_aw[0].len)
        else $error("AW %h length %0d does not match the request split", awaddr, awlen + 1);
        if (expect_aw.size() != 0) begin
          void'(expect_aw.pop_front());
        end
        outstanding[awid] <= 1'b1;
        aw_count <= aw_count + 1;
      end

      if (client_taken) begin
        a_client_last :
        assert (request_beats.size() != 0 && w_last == (client_beat + 1 == request_beats[0]))
        else $error("client w_last %b on beat %0d", w_last, client_beat);
        client_beats.push_back('{data: w_data, strb: w_strb});
        if (request_beats.size() != 0 && client_beat + 1 == request_beats[0]) begin
          void'(request_beats.pop_front());
          client_beat <= 0;
        end else begin
          client_beat <= client_beat + 1;
        end
      end

      if (w_taken) begin
        a_w_data :
        assert (client_beats.size() != 0 && wdata == client_beats[0].data &&
                wstrb == client_beats[0].strb)
        else $error("W beat does not match the next client beat");
        a_w_last :
        assert (expect_w.size() != 0 && wlast == (w_beat == expect_w[0]))
        else $error("WLAST %b on beat %0d", wlast, w_beat);
        // W may lead AW by one burst at most.
        a_w_lead :
        assert (w_beat != 0 || w_bursts_begun <= aw_count + longint'(aw_taken))
        else $error("W data of a burst began two bursts ahead of AW");
        if (client_beats.size() != 0) begin
          void'(client_beats.pop_front());
        end
        if (w_beat == 0) begin
          w_bursts_begun <= w_bursts_begun + 1;
        end
        if (wlast) begin
          if (expect_w.size() != 0) begin
            void'(expect_w.pop_front());
          end
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      if (b_taken) begin
        outstanding[bid] <= 1'b0;
      end

      if (b_valid) begin
        a_completion_expected :
        assert (open_requests.exists({b_tag, b_kind}) && open_requests[{b_tag, b_kind}] != 0)
        else $error("completion for tag %0d kind %0d with no request open", b_tag, b_kind);
        if (open_requests.exists({b_tag, b_kind}) && open_requests[{b_tag, b_kind}] != 0) begin
          open_requests[{b_tag, b_kind}] = open_requests[{b_tag, b_kind}] - 1;
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  // SHADOW EVENT ORDER
  // Failure time is the cycle an event appears in the table, and issue order breaks ties.
  longint unsigned cycle_count;
  longint unsigned issue_count;
  longint unsigned issue_seq[Ids];
  longint unsigned raised_at[Ids];
  longint unsigned raise_now[Ids];
  logic [Ids-1:0] event_before;
  int first_event;
  logic taken_over_older;  // an earlier-issued burst's event still waits
  logic tie_over_id;  // a same-cycle failure with a lower ID still waits

  always_comb begin
    first_event = -1;
    for (int i = 0; i < Ids; i++) begin
      raise_now[i] = (id_event[i] && !event_before[i]) ? cycle_count : raised_at[i];
    end
    for (int i = 0; i < Ids; i++) begin
      if (id_event[i] && (first_event < 0 || raise_now[i] < raise_now[first_event] ||
                          (raise_now[i] == raise_now[first_event] &&
                           issue_seq[i] < issue_seq[first_event]))) begin
        first_event = i;
      end
    end
    taken_over_older = 1'b0;
    tie_over_id = 1'b0;
    for (int i = 0; i < Ids; i++) begin
      if (event_take && id_event[i] && i != int'(event_id)) begin
        if (issue_seq[i] < issue_seq[event_id]) taken_over_older = 1'b1;
        if (raise_now[i] == raise_now[event_id] && i < int'(event_id)) tie_over_id = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count  <= 0;
      issue_count  <= 0;
      event_before <= '0;
    end else begin
      cycle_count  <= cycle_count + 1;
      event_before <= id_event;
      if (issue) begin
        issue_seq[issue_id] <= issue_count;
        issue_count <= issue_count + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Ids; i++) raised_at[i] <= raise_now[i];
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
                   !rst_n |=> !awvalid && !wvalid && !bready && !b_valid && !err_valid &&
                   !req_ready && !w_ready);

  default disable iff (!rst_n || reset_edge);

  // ADDRESS CHANNEL
  a_aw_known :
  assert property (!$isunknown(awvalid) && (!awvalid || !$isunknown({awid, awaddr, awlen})));

  a_aw_held :
  assert property (awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen}));

  a_aw_fixed :
  assert property (awvalid |-> awsize == 3'b110 && awburst == 2'b01 && awcache == 4'b0011 &&
                   awprot == 3'b000);

  a_aw_page :
  assert property (awvalid |-> int'(awaddr[11:0]) + (int'(awlen) + 1) * BeatBytes <= 4096);

  // An ID that completes on the same edge may be issued again.
  a_aw_id_free :
  assert property (aw_taken |-> !outstanding[awid] || (b_taken && bid == awid));

  a_outstanding :
  assert property (outstanding_count <= Ids);

  // DATA CHANNEL
  a_w_known :
  assert property (!$isunknown(wvalid) && (!wvalid || !$isunknown({wlast, wstrb})));

  a_w_held :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));

  // The order queue holds one entry per reserved ID, so it never overflows.
  a_w_order_room :
  assert property (issue |-> w_order_ready);

  // RESPONSE CHANNEL
  a_bready :
  assert property ($past(rst_n) |-> bready);

  a_b_detail :
  assert property (b_valid |-> b_detail <= 8'd3);

  // CLIENT LINK
  a_req_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_beats, req_tag, req_kind}
  ));

  a_req_legal :
  assert property (req_valid |-> req_beats >= 1 && req_beats <= 256 && req_addr[5:0] == '0);

  a_client_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}));

  // ERROR EVENTS
  a_err_held :
  assert property (err_valid && !err_ready |=> err_valid && $stable(
      {err_tag, err_code, err_detail, err_addr, err_fatal}
  ));

  a_event_order :
  assert property (event_take |-> int'(event_id) == first_event)
  else
    $error("event of ID %0d taken while ID %0d failed first", $sampled(event_id),
           $sampled(first_event));

  a_err_code :
  assert property (err_valid |-> err_code == KT_CODE_WRITE_ERROR && err_detail >= 1 &&
                   err_detail <= 3);

  // COVERAGE
  c_all_ids :
  cover property (outstanding_count == Ids);

  c_split :
  cover property (req_valid && req_ready &&
                  int'(req_addr[11:0]) + int'(req_beats) * BeatBytes > 4096);

  c_w_before_aw :
  cover property (w_taken && !aw_taken && aw_count < w_bursts_begun);

  c_error_completion :
  cover property (b_valid && b_detail != 0);

  c_slverr_response :
  cover property (b_taken && bresp == 2'b10);

  c_decerr_response :
  cover property (b_taken && bresp == 2'b11);

  c_event_over_older :
  cover property (taken_over_older);

  c_event_tie_over_id :
  cover property (tie_over_id);

  c_fatal_event :
  cover property (err_valid && err_ready && err_fatal);

endmodule
