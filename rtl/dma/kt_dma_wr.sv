// AXI4 write manager that splits write requests into bursts and reports one completion per request.
module kt_dma_wr
  import kt_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic            [KtTimeoutW-1:0] timeout,
          kt_wr_if.manager                  req,
          kt_err_if.src                     err,

    // AXI4 WRITE MANAGER
    output logic                   awvalid,
    input  logic                   awready,
    output logic [   KtAxiIdW-1:0] awid,
    output logic [    KtAddrW-1:0] awaddr,
    output logic [            7:0] awlen,
    output logic [            2:0] awsize,
    output logic [            1:0] awburst,
    output logic [            3:0] awcache,
    output logic [            2:0] awprot,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [  KtWrDataW-1:0] wdata,
    output logic [KtWrDataW/8-1:0] wstrb,
    output logic                   wlast,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [   KtAxiIdW-1:0] bid,
    input  logic [            1:0] bresp
);

  localparam int BeatBytes = KtWrDataW / 8;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int PageShift = 12;
  localparam int unsigned PageBeats = (1 << PageShift) / BeatBytes;
  localparam int PageBeatW = $clog2(PageBeats) + 1;
  localparam int unsigned Ids = 1 << KtAxiIdW;
  localparam int unsigned Slots = 16;  // requests in flight
  localparam int SlotW = $clog2(Slots);
  localparam int LenW = 8;
  localparam int SpanW = KtBeatsW + 1;
  localparam int BurstsW = SpanW - (PageShift - BeatShift) + 1;  // bursts of one request, 1 to 5
  localparam int WordW = KtAxiIdW + 1 + KtWrDataW / 8 + KtWrDataW;
  localparam logic [KtTimeoutW-1:0] TimerLast = 1;

  typedef struct packed {
    logic [KtAxiIdW-1:0] id;
    logic [LenW-1:0]     len;
  } w_burst_t;

  // REQUEST SLOTS
  logic run;
  logic accept;
  logic [Slots-1:0] slot_active;
  logic [KtTagW-1:0] slot_tag[Slots];
  kt_wr_kind_e slot_kind[Slots];
  logic [BurstsW-1:0] slot_left[Slots];  // bursts not yet ended
  logic [1:0] slot_worst[Slots];
  logic [SlotW-1:0] free_slot;
  logic slot_available;
  logic [Slots-1:0] slot_finished;
  logic [Slots-1:0] free_slot_hot;
  logic [Slots-1:0] finish_slot_hot;
  logic [Slots-1:0] ok_slot_hot;
  logic [Slots-1:0] service_slot_hot;
  logic [SlotW-1:0] finish_slot;
  logic [SpanW-1:0] req_span;
  logic [BurstsW-1:0] req_bursts;

  // REQUEST SPLITTING
  logic split_valid;
  logic [KtAddrW-1:0] split_addr;
  logic [KtBeatsW-1:0] split_beats;
  logic [SlotW-1:0] split_slot;
  logic [PageBeatW-1:0] page_left;
  logic last_burst;
  logic [KtBeatsW-1:0] burst_beats;
  logic issue;
  logic [KtAxiIdW-1:0] free_id;
  logic id_available;

  // BURST TABLE, one entry per ID
  logic [Ids-1:0] id_valid;  // ID reserved
  logic [Ids-1:0] id_aw_done;
  logic [Ids-1:0] id_w_done;
  logic [Ids-1:0] id_b_done;
  logic [Ids-1:0] id_late;  // timed out, waiting for the late response
  logic [Ids-1:0] id_event;  // failure not yet reported
  logic [Ids-1:0] id_raise;  // failures of this cycle
  logic [Ids-1:0] id_ahead[Ids];  // IDs whose failure is taken before this one's
  logic [Ids-1:0] event_first;
  logic [1:0] id_detail[Ids];
  logic [SlotW-1:0] id_slot[Ids];
  logic [KtAddrW-1:0] id_addr[Ids];
  logic [KtTimeoutW-1:0] id_timer[Ids];
  logic [Ids-1:0] id_alloc;
  logic [Ids-1:0] id_b_hit;
  logic [Ids-1:0] id_expire;
  logic [Ids-1:0] id_served;
  logic [Ids-1:0] aw_id_hot;
  logic [Ids-1:0] w_id_hot;

  // WRITE DATA
  logic w_order_ready;
  w_burst_t w_order_in;
  logic w_order_valid;
  w_burst_t w_order_head;
  logic [4:0] w_order_count;
  logic [LenW-1:0] w_beat;
  logic w_take;
  logic w_take_last;
  logic skid_ready;
  logic [WordW-1:0] skid_in;
  logic [WordW-1:0] skid_out;
  logic [KtAxiIdW-1:0] w_id;
  logic w_stall;

  // WRITE RESPONSE
  logic b_valid;
  logic [KtAxiIdW-1:0] b_id;
  logic [1:0] b_resp;
  logic b_hit;
  logic b_error;
  logic ok_end;
  logic [SlotW-1:0] ok_slot;

  // FAILURE SERVICE
  logic fatal_pending;
  logic [KtAxiIdW-1:0] event_id;
  logic service_load;
  logic service_valid;
  logic service_fatal;
  logic service_post;  // reported on the error link
  logic service_done;
  logic service_end;
  logic [SlotW-1:0] service_slot;
  logic [1:0] service_detail;
  logic [KtTagW-1:0] service_tag;
  logic [KtAddrW-1:0] service_addr;

  // COMPLETIONS
  logic done_valid_next;
  logic done_valid;
  logic [KtTagW-1:0] done_tag;
  kt_wr_kind_e done_kind;
  logic [1:0] done_detail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // Index of the lowest set bit, for IDs and slots alike.
  function automatic logic [SlotW-1:0] lowest(input logic [Slots-1:0] mask);
    lowest = '0;
    for (int unsigned i = Slots; i > 0; i--) begin
      if (mask[i-1]) begin
        lowest = SlotW'(i - 1);
      end
    end
  endfunction

  // REQUEST ACCEPTANCE
  assign free_slot = lowest(~slot_active);

  assign slot_available = !(&slot_active);
  assign req.req_ready = run && !split_valid && slot_available;
  assign accept = req.req_valid && req.req_ready;
  assign req_span = SpanW'(req.req_addr[PageShift-1:BeatShift]) + SpanW'(req.req_beats) - 1'b1;
  assign req_bursts = BurstsW'(req_span >> (PageShift - BeatShift)) + 1'b1;

  // REQUEST SPLITTING
  assign page_left = PageBeatW'(PageBeats) - PageBeatW'(split_addr[PageShift-1:BeatShift]);
  assign last_burst = split_beats <= KtBeatsW'(page_left);
  assign burst_beats = last_burst ? split_beats : KtBeatsW'(page_left);
  assign issue = split_valid && !awvalid && id_available;

  // Each register takes one enable and a two-way data select, so that synthesis leaves no
  // unknown default input behind the hold multiplexer. A request is accepted only while no split
  // is in progress, so accept and issue never coincide.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_valid <= 1'b0;
    end else if (accept || (issue && last_burst)) begin
      split_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept || issue) begin
      split_addr  <= accept ? req.req_addr :
          {split_addr[KtAddrW-1:PageShift] + 1'b1, PageShift'(0)};
      split_beats <= accept ? req.req_beats : split_beats - burst_beats;
    end
    if (accept) begin
      split_slot <= free_slot;
    end
  end

  // ID ALLOCATION
  assign free_id = lowest(~id_valid);

  assign id_available = !(&id_valid);

  // ADDRESS CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else if (issue) begin
      awvalid <= 1'b1;
    end else if (awready) begin
      awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      awid   <= free_id;
      awaddr <= split_addr;
      awlen  <= LenW'(burst_beats - 1'b1);
    end
  end

  assign awsize  = 3'(BeatShift);
  assign awburst = 2'b01;
  assign awcache = 4'b0011;
  assign awprot  = 3'b000;

  // WRITE DATA ORDER
  // Bursts enter this queue as their address is issued, so W data can lead AW by one burst at most.
  kt_fifo #(
      .WIDTH($bits(w_burst_t)),
      .DEPTH(Ids)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (w_order_ready),
      .in_data  (w_order_in),
      .out_valid(w_order_valid),
      .out_ready(w_take_last),
      .out_data (w_order_head),
      .count    (w_order_count)
  );

  assign w_order_in = '{id: free_id, len: LenW'(burst_beats - 1'b1)};
  assign req.w_ready = w_order_valid && skid_ready;
  assign w_take = req.w_valid && req.w_ready;
  assign w_take_last = w_take && (w_beat == w_order_head.len);
  assign skid_in = {w_order_head.id, w_beat == w_order_head.len, req.w_strb, req.w_data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_take_last) begin
      w_beat <= '0;
    end else if (w_take) begin
      w_beat <= w_beat + 1'b1;
    end
  end

  kt_skid #(
      .WIDTH(WordW)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req.w_valid && w_order_valid),
      .in_ready (skid_ready),
      .in_data  (skid_in),
      .out_valid(wvalid),
      .out_ready(wready),
      .out_data (skid_out)
  );

  assign {w_id, wlast, wstrb, wdata} = skid_out;
  assign w_stall = wvalid && !wready;

  // WRITE RESPONSE INPUT STAGE
  assign bready = run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= bvalid && bready;
    end
  end

  always_ff @(posedge clk) begin
    if (bvalid) begin
      b_id   <= bid;
      b_resp <= bresp;
    end
  end

  // A response for an ID with no burst, or a second one, is ignored.
  assign b_hit = b_valid && id_valid[b_id] && !id_b_done[b_id];
  assign b_error = b_resp[1];
  assign ok_end = b_hit && !id_late[b_id] && !b_error;
  assign ok_slot = id_slot[b_id];

  // BURST TABLE
  assign id_alloc = issue ? Ids'(1'b1) << free_id : '0;
  assign id_b_hit = b_hit ? Ids'(1'b1) << b_id : '0;
  assign id_served = (service_load && !fatal_pending) ? Ids'(1'b1) << event_id : '0;
  assign aw_id_hot = Ids'(1'b1) << awid;
  assign w_id_hot = Ids'(1'b1) << w_id;

  for (genvar i = 0; i < Ids; i++) begin : g_id
    logic aw_wait;
    logic aw_accept;
    logic counting;

    // The timer runs only while the burst waits on the subordinate. A W stall holds up every
    // burst whose data is not complete, while a client that is slow with data stops the timer.
    // The address handshake restarts it, so a burst behind a held beat never expires before
    // the burst that owns the beat.
    assign aw_wait = awvalid && !awready && aw_id_hot[i];
    assign aw_accept = awvalid && awready && aw_id_hot[i];
    assign counting = id_valid[i] && !id_late[i] && !id_b_done[i] && !aw_accept &&
        (aw_wait || (!id_w_done[i] && w_stall) || (id_aw_done[i] && id_w_done[i]));
    assign id_expire[i] = counting && !id_b_hit[i] && (id_timer[i] == TimerLast);
    assign id_raise[i] = id_expire[i] || (id_b_hit[i] && !id_late[i] && b_error);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        id_valid[i]   <= 1'b0;
        id_aw_done[i] <= 1'b0;
        id_w_done[i]  <= 1'b0;
        id_b_done[i]  <= 1'b0;
        id_late[i]    <= 1'b0;
        id_event[i]   <= 1'b0;
      end else if (id_alloc[i]) begin
        id_valid[i]   <= 1'b1;
        id_aw_done[i] <= 1'b0;
        id_w_done[i]  <= 1'b0;
        id_b_done[i]  <= 1'b0;
        id_late[i]    <= 1'b0;
        id_event[i]   <= 1'b0;
      end else begin
        if (id_b_done[i] && !id_event[i]) begin
          id_valid[i] <= 1'b0;
        end
        if (awvalid && awready && aw_id_hot[i]) begin
          id_aw_done[i] <= 1'b1;
        end
        if (wvalid && wready && wlast && w_id_hot[i]) begin
          id_w_done[i] <= 1'b1;
        end
        if (id_b_hit[i]) begin
          id_b_done[i] <= 1'b1;
        end
        if (id_expire[i]) begin
          id_late[i] <= 1'b1;
        end
        if (id_raise[i]) begin
          id_event[i] <= 1'b1;
        end else if (id_served[i]) begin
          id_event[i] <= 1'b0;
        end
      end
    end

    // failure order
    // A failing burst moves behind the waiting failures and ahead of every running burst, so
    // events leave in failure order and bursts failing in one cycle keep their issue order.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        id_ahead[i] <= '0;
      end else if (id_alloc[i]) begin
        id_ahead[i] <= id_valid;
      end else if (id_raise[i]) begin
        id_ahead[i] <= id_ahead[i] & (id_event | id_raise);
      end else if (!id_event[i]) begin
        id_ahead[i] <= (id_ahead[i] & ~id_alloc) | id_raise;
      end else begin
        id_ahead[i] <= id_ahead[i] & ~id_alloc;
      end
    end

    assign event_first[i] = id_event[i] && !(|(id_ahead[i] & id_event));

    always_ff @(posedge clk) begin
      if (id_alloc[i]) begin
        id_slot[i] <= split_slot;
        id_addr[i] <= split_addr;
      end
    end

    always_ff @(posedge clk) begin
      if (id_raise[i]) begin
        id_detail[i] <= id_expire[i] ? KtDetailTimeout[1:0] :
            (b_resp == KT_RESP_DECERR) ? KtDetailDecerr[1:0] : KtDetailSlverr[1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!counting) begin
        id_timer[i] <= timeout;
      end else begin
        id_timer[i] <= id_timer[i] - 1'b1;
      end
    end
  end

  // PORT TIMEOUT
  kt_dma_port_timeout #(
      .Ids(Ids)
  ) u_port_timeout (
      .clk     (clk),
      .rst_n   (rst_n),
      .timeout (timeout),
      .id_valid(id_valid),
      .id_late (id_late),
      .id_done (id_b_done),
      .taken   (service_load),
      .pending (fatal_pending)
  );

  // FAILURE SERVICE
  // A failed burst ends for its request only once its event is accepted, so the job queue
  // records the error before the request completes. Status writes post no event, because
  // the packer reports them. Events are taken in failure order, and in issue order within a
  // cycle, because the job keeps the address of its first event.
  assign event_id = lowest(event_first);

  assign service_done = service_valid && (!service_post || err.ready);
  assign service_load = !service_valid || service_done;
  assign service_end = service_done && !service_fatal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      service_valid <= 1'b0;
    end else if (service_load) begin
      service_valid <= fatal_pending || (|id_event);
    end
  end

  always_ff @(posedge clk) begin
    if (service_load) begin
      if (fatal_pending) begin
        service_fatal  <= 1'b1;
        service_post   <= 1'b1;
        service_slot   <= '0;
        service_detail <= KtDetailTimeout[1:0];
        service_tag    <= '0;
        service_addr   <= '0;
      end else begin
        service_fatal  <= 1'b0;
        service_post   <= slot_kind[id_slot[event_id]] != KT_WR_STATUS;
        service_slot   <= id_slot[event_id];
        service_detail <= id_detail[event_id];
        service_tag    <= slot_tag[id_slot[event_id]];
        service_addr   <= id_addr[event_id];
      end
    end
  end

  assign err.valid        = service_valid && service_post;
  assign err.fatal        = service_fatal;
  assign err.tag          = service_tag;
  assign err.code         = KT_CODE_WRITE_ERROR;
  assign err.detail       = {6'd0, service_detail};
  assign err.addr         = service_addr;

  // REQUEST SLOTS
  assign free_slot_hot    = Slots'(1'b1) << free_slot;
  assign finish_slot_hot  = Slots'(1'b1) << finish_slot;
  assign ok_slot_hot      = Slots'(1'b1) << ok_slot;
  assign service_slot_hot = Slots'(1'b1) << service_slot;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic take_ok;
    logic take_service;

    assign take_ok = ok_end && ok_slot_hot[s];
    assign take_service = service_end && service_slot_hot[s];
    assign slot_finished[s] = slot_active[s] && (slot_left[s] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_active[s] <= 1'b0;
      end else if (accept && free_slot_hot[s]) begin
        slot_active[s] <= 1'b1;
      end else if (done_valid_next && finish_slot_hot[s]) begin
        slot_active[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (accept && free_slot_hot[s]) begin
        slot_tag[s]   <= req.req_tag;
        slot_kind[s]  <= req.req_kind;
        slot_left[s]  <= req_bursts;
        slot_worst[s] <= '0;
      end else begin
        slot_left[s] <= slot_left[s] - BurstsW'(take_ok) - BurstsW'(take_service);
        if (take_service && (service_detail > slot_worst[s])) begin
          slot_worst[s] <= service_detail;
        end
      end
    end
  end

  // COMPLETIONS
  assign finish_slot = lowest(slot_finished);

  assign done_valid_next = |slot_finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= done_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid_next) begin
      done_tag    <= slot_tag[finish_slot];
      done_kind   <= slot_kind[finish_slot];
      done_detail <= slot_worst[finish_slot];
    end
  end

  assign req.b_valid  = done_valid;
  assign req.b_tag    = done_tag;
  assign req.b_kind   = done_kind;
  assign req.b_detail = {6'd0, done_detail};

  // The data path counts beats itself, so the client's last flag is only checked by assertion.
  logic unused_inputs;
  assign unused_inputs = req.w_last ^ w_order_ready ^ (^w_order_count);

endmodule
