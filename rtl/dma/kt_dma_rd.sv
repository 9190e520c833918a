// AXI4 read manager that splits routed reads into bursts and returns every beat with its route.
module kt_dma_rd
  import kt_pkg::*;
#(
    parameter int DataW = KtChnDataW,
    parameter int IdW   = KtAxiIdW
) (
    input  logic                             clk,
    input  logic                             rst_n,
           kt_ctx_if.user                    ctx,
    input  logic            [KtTimeoutW-1:0] timeout,
           kt_rd_if.manager                  req,
           kt_err_if.src                     err,
    output logic            [    KtTags-1:0] busy_tag,

    // AXI4 READ MANAGER
    output logic                arvalid,
    input  logic                arready,
    output logic [     IdW-1:0] arid,
    output logic [ KtAddrW-1:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic [         3:0] arcache,
    output logic [         2:0] arprot,
    input  logic                rvalid,
    output logic                rready,
    input  logic [     IdW-1:0] rid,
    input  logic [   DataW-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast
);

  localparam int BeatBytes = DataW / 8;
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int PageShift = 12;
  localparam int unsigned PageBeats = (1 << PageShift) / BeatBytes;
  localparam int PageBeatW = $clog2(PageBeats) + 1;
  localparam int unsigned Ids = 1 << IdW;
  localparam int LenW = 8;
  localparam int RouteBeatW = 6;
  localparam logic [KtTimeoutW-1:0] TimerLast = 1;

  typedef struct packed {
    kt_rd_route_t       route;  // route of the first beat
    logic [KtAddrW-1:0] addr;
    logic [LenW-1:0]    len;
  } burst_t;

  // REQUEST SPLITTING
  logic                          run;
  logic                          accept;
  logic                          split_valid;
  logic         [   KtAddrW-1:0] split_addr;
  logic         [  KtBeatsW-1:0] split_beats;  // beats not yet issued
  kt_rd_route_t                  split_route;
  logic                          split_drop;
  logic         [ PageBeatW-1:0] page_left;
  logic                          last_burst;
  logic         [  KtBeatsW-1:0] burst_beats;
  logic                          issue;
  logic         [       IdW-1:0] free_id;
  logic                          id_available;

  // BURST TABLE, one entry per ID
  logic         [       Ids-1:0] id_valid;  // ID reserved
  logic         [       Ids-1:0] id_accepted;  // address handshake done
  logic         [       Ids-1:0] id_done;  // final beat received
  logic         [       Ids-1:0] id_late;  // ended early, waiting for the rest of the response
  logic         [       Ids-1:0] id_failed;  // error seen, remaining beats dropped
  logic         [       Ids-1:0] id_event;  // error event not yet posted
  burst_t                        id_burst                                             [Ids];
  logic         [      LenW-1:0] id_count                                             [Ids];
  logic         [KtTimeoutW-1:0] id_timer                                             [Ids];
  kt_code_e                      id_code                                              [Ids];
  logic         [           7:0] id_detail                                            [Ids];
  logic         [       Ids-1:0] id_alloc;
  logic         [       Ids-1:0] id_hit;
  logic         [       Ids-1:0] id_expire;
  logic         [       Ids-1:0] id_posted;
  logic         [       Ids-1:0] ar_taken_id;

  // READ DATA PIPELINE
  logic                          beat_valid;
  logic         [       IdW-1:0] beat_id;
  logic         [     DataW-1:0] beat_data;
  logic         [           1:0] beat_resp;
  logic                          beat_last;
  logic                          beat_accepted;
  logic                          hit;
  kt_rd_route_t                  hit_route;
  logic         [      LenW-1:0] hit_len;
  logic         [      LenW-1:0] hit_count;
  logic                          expected_last;
  logic                          resp_error;
  logic                          seq_error;
  logic                          quiet;
  logic                          deliver;
  logic                          raise;
  kt_code_e                      raise_code;
  logic         [           7:0] raise_detail;
  logic                          rsp_valid;
  logic         [     DataW-1:0] rsp_data;
  kt_rd_route_t                  rsp_route;

  // ERROR EVENTS
  logic                          fatal_pending;
  logic                          event_load;
  logic         [       IdW-1:0] event_id;
  logic                          err_valid;
  logic                          err_fatal;
  logic         [    KtTagW-1:0] err_tag;
  kt_code_e                      err_code;
  logic         [           7:0] err_detail;
  logic         [   KtAddrW-1:0] err_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else begin
      run <= 1'b1;
    end
  end

  // REQUEST SPLITTING
  assign req.req_ready = run && !split_valid;
  assign accept = req.req_valid && req.req_ready;
  assign split_drop = split_valid && ctx.abort[split_route.tag];
  assign page_left = PageBeatW'(PageBeats) - PageBeatW'(split_addr[PageShift-1:BeatShift]);
  assign last_burst = split_beats <= KtBeatsW'(page_left);
  assign burst_beats = last_burst ? split_beats : KtBeatsW'(page_left);
  assign issue = split_valid && !split_drop && !arvalid && id_available;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_valid <= 1'b0;
    end else if (accept) begin
      split_valid <= !ctx.abort[req.req_route.tag];
    end else if (split_drop || (issue && last_burst)) begin
      split_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      split_addr  <= req.req_addr;
      split_beats <= req.req_beats;
      split_route <= req.req_route;
    end else if (issue) begin
      split_addr <= {split_addr[KtAddrW-1:PageShift] + 1'b1, PageShift'(0)};
      split_beats <= split_beats - burst_beats;
      split_route.beat <= split_route.beat + RouteBeatW'(burst_beats);
    end
  end

  // ID ALLOCATION
  function automatic logic [IdW-1:0] lowest(input logic [Ids-1:0] mask);
    lowest = '0;
    for (int unsigned i = Ids; i > 0; i--) begin
      if (mask[i-1]) begin
        lowest = IdW'(i - 1);
      end
    end
  endfunction

  assign free_id = lowest(~id_valid);

  assign id_available = !(&id_valid);

  // ADDRESS CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (issue) begin
      arvalid <= 1'b1;
    end else if (arready) begin
      arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      arid   <= free_id;
      araddr <= split_addr;
      arlen  <= LenW'(burst_beats - 1'b1);
    end
  end

  assign arsize  = 3'(BeatShift);
  assign arburst = 2'b01;
  assign arcache = 4'b0011;
  assign arprot  = 3'b000;

  // READ DATA INPUT STAGE
  assign rready  = run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rvalid && rready;
    end
  end

  always_ff @(posedge clk) begin
    if (rvalid) begin
      beat_id   <= rid;
      beat_data <= rdata;
      beat_resp <= rresp;
      beat_last <= rlast;
      beat_accepted <= id_accepted[rid];
    end
  end

  // BEAT CHECK AND ROUTING
  // A beat for an ID with no burst, or after the burst's final beat, is dropped. So is a beat
  // that arrives before its ID's address handshake or in the same cycle, which no memory may send.
  assign hit = beat_valid && beat_accepted && id_accepted[beat_id] && id_valid[beat_id] && !id_done[beat_id];
  assign hit_route = id_burst[beat_id].route;
  assign hit_len = id_burst[beat_id].len;
  assign hit_count = id_count[beat_id];
  assign expected_last = hit_count == hit_len;
  assign resp_error = beat_resp[1];
  assign seq_error = beat_last != expected_last;
  assign quiet = id_late[beat_id] || id_failed[beat_id] || ctx.abort[hit_route.tag];
  assign deliver = hit && !quiet && !resp_error && !seq_error;
  assign raise = hit && !quiet && (resp_error || seq_error);

  always_comb begin
    if (resp_error) begin
      raise_code   = KT_CODE_ABORTED;
      raise_detail = (beat_resp == KT_RESP_DECERR) ? KtDetailDecerr : KtDetailSlverr;
    end else begin
      raise_code   = KT_CODE_SEQUENCE_ERROR;
      raise_detail = beat_last ? KtDetailRlastEarly : KtDetailRlastMissing;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= deliver;
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      rsp_data <= beat_data;
      rsp_route <= hit_route;
      rsp_route.beat <= hit_route.beat + RouteBeatW'(hit_count);
    end
  end

  assign req.rsp_valid = rsp_valid;
  assign req.rsp_data = rsp_data;
  assign req.rsp_route = rsp_route;

  // BURST TABLE
  assign id_alloc = issue ? Ids'(1'b1) << free_id : '0;
  assign id_hit = hit ? Ids'(1'b1) << beat_id : '0;
  assign ar_taken_id = (arvalid && arready) ? Ids'(1'b1) << arid : '0;
  assign id_posted = (event_load && !fatal_pending) ? Ids'(1'b1) << event_id : '0;

  for (genvar i = 0; i < Ids; i++) begin : g_id
    logic ar_taken;
    logic counting;

    assign ar_taken = ar_taken_id[i];
    assign counting = id_valid[i] && !id_done[i] && !id_late[i];
    assign id_expire[i] = counting && !id_hit[i] && !ar_taken && (id_timer[i] == TimerLast);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        id_valid[i]    <= 1'b0;
        id_accepted[i] <= 1'b0;
        id_done[i]     <= 1'b0;
        id_late[i]     <= 1'b0;
        id_failed[i]   <= 1'b0;
        id_event[i]    <= 1'b0;
      end else if (id_alloc[i]) begin
        id_valid[i]    <= 1'b1;
        id_accepted[i] <= 1'b0;
        id_done[i]     <= 1'b0;
        id_late[i]     <= 1'b0;
        id_failed[i]   <= 1'b0;
        id_event[i]    <= 1'b0;
      end else begin
        if (id_done[i] && !id_event[i]) begin
          id_valid[i] <= 1'b0;
        end
        if (ar_taken) begin
          id_accepted[i] <= 1'b1;
        end
        // A final beat without RLAST ends the burst for its job, but the memory may still send
        // beats on the ID, so the ID is kept until the beat with RLAST as after a timeout.
        if (id_hit[i] && beat_last) begin
          id_done[i] <= 1'b1;
        end
        if (id_expire[i] || (id_hit[i] && expected_last && !beat_last)) begin
          id_late[i] <= 1'b1;
        end
        if (id_hit[i] && (resp_error || seq_error)) begin
          id_failed[i] <= 1'b1;
        end
        // A timeout after an error needs no event of its own.
        if ((id_hit[i] && raise) ||
            (id_expire[i] && !id_failed[i] && !ctx.abort[id_burst[i].route.tag])) begin
          id_event[i] <= 1'b1;
        end else if (id_posted[i]) begin
          id_event[i] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (id_alloc[i]) begin
        id_burst[i] <= '{route: split_route, addr: split_addr, len: LenW'(burst_beats - 1'b1)};
        id_count[i] <= '0;
      end else if (id_hit[i]) begin
        id_count[i] <= id_count[i] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (id_hit[i] && raise) begin
        id_code[i]   <= raise_code;
        id_detail[i] <= raise_detail;
      end else if (id_expire[i]) begin
        id_code[i]   <= KT_CODE_ABORTED;
        id_detail[i] <= KtDetailTimeout;
      end
    end

    // The timer runs from allocation, so an address that is never accepted times out too.
    always_ff @(posedge clk) begin
      if (id_alloc[i] || ar_taken || id_hit[i]) begin
        id_timer[i] <= timeout;
      end else if (counting) begin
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
      .id_done (id_done),
      .taken   (event_load),
      .pending (fatal_pending)
  );

  // EVENT OUTPUT
  assign event_id   = lowest(id_event);

  assign event_load = !err_valid || err.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else if (event_load) begin
      err_valid <= fatal_pending || (|id_event);
    end
  end

  always_ff @(posedge clk) begin
    if (event_load) begin
      if (fatal_pending) begin
        err_fatal  <= 1'b1;
        err_tag    <= '0;
        err_code   <= KT_CODE_ABORTED;
        err_detail <= KtDetailTimeout;
        err_addr   <= '0;
      end else begin
        err_fatal  <= 1'b0;
        err_tag    <= id_burst[event_id].route.tag;
        err_code   <= id_code[event_id];
        err_detail <= id_detail[event_id];
        err_addr   <= id_burst[event_id].addr;
      end
    end
  end

  assign err.valid  = err_valid;
  assign err.fatal  = err_fatal;
  assign err.tag    = err_tag;
  assign err.code   = err_code;
  assign err.detail = err_detail;
  assign err.addr   = err_addr;

  // BUSY PER TAG
  // A timed-out burst no longer holds its job, although its ID stays reserved. Each tag is
  // indexed only under its valid, so that a route never written cannot make the mask unknown.
  always_comb begin
    busy_tag = '0;
    if (split_valid) begin
      busy_tag[split_route.tag] = 1'b1;
    end
    if (rsp_valid) begin
      busy_tag[rsp_route.tag] = 1'b1;
    end
    for (int unsigned i = 0; i < Ids; i++) begin
      if (id_valid[i] && !id_done[i] && !id_late[i]) begin
        busy_tag[id_burst[i].route.tag] = 1'b1;
      end
    end
  end

endmodule
