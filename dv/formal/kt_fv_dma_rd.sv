// Formal harness for kt_dma_rd's burst table with a free AXI subordinate.
module kt_fv_dma_rd
  import kt_pkg::*;
#(
    parameter int DataW = 128,  // smallest beat whose 4 KB page fits the 9-bit beat count
    parameter int IdW = 2,
    parameter int BeatsMax = 4,  // longest request
    parameter int Timeout = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [KtTags-1:0] abort,

    // requester
    input logic                        req_valid,
    input logic         [ KtAddrW-1:0] req_addr,
    input logic         [KtBeatsW-1:0] req_beats,
    input kt_rd_route_t                req_route,
    input logic                        err_ready,

    // subordinate
    input logic           arready,
    input logic           rvalid,
    input logic [IdW-1:0] rid,
    input logic [    1:0] rresp
);

  localparam int Ids = 1 << IdW;
  localparam int BeatBytes = DataW / 8;
  localparam int QuietW = 5;

  kt_ctx_if ctx ();
  kt_rd_if #(.DataW(DataW)) req ();
  kt_err_if err ();

  logic [KtTags-1:0] busy_tag;
  logic [KtTimeoutW-1:0] timeout;
  logic arvalid;
  logic [IdW-1:0] arid;
  logic [KtAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rready;
  logic [DataW-1:0] rdata;
  logic rlast;

  assign timeout = KtTimeoutW'(Timeout);
  assign ctx.ctx = '0;
  assign ctx.valid = '1;
  assign ctx.abort = abort;
  assign ctx.err = '0;
  assign ctx.halted = 1'b0;

  assign req.req_valid = req_valid;
  assign req.req_addr = req_addr;
  assign req.req_beats = req_beats;
  assign req.req_route = req_route;
  assign err.ready = err_ready;

  kt_dma_rd #(
      .DataW(DataW),
      .IdW  (IdW)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx),
      .timeout (timeout),
      .req     (req),
      .err     (err),
      .busy_tag(busy_tag),
      .arvalid (arvalid),
      .arready (arready),
      .arid    (arid),
      .araddr  (araddr),
      .arlen   (arlen),
      .arsize  (arsize),
      .arburst (arburst),
      .arcache (arcache),
      .arprot  (arprot),
      .rvalid  (rvalid),
      .rready  (rready),
      .rid     (rid),
      .rdata   (rdata),
      .rresp   (rresp),
      .rlast   (rlast)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // REQUESTER HOLDS A REFUSED REQUEST
  logic req_stalled;
  logic [KtAddrW+KtBeatsW+$bits(kt_rd_route_t)-1:0] req_held;

  always_ff @(posedge clk) begin
    req_stalled <= rst_n && req_valid && !req.req_ready;
    req_held <= {req_addr, req_beats, req_route};
  end

  always_comb begin
    if (req_stalled) assume (req_valid && {req_addr, req_beats, req_route} == req_held);
    if (req_valid) begin
      assume (req_beats >= KtBeatsW'(1) && req_beats <= KtBeatsW'(BeatsMax));
      assume (req_addr[$clog2(BeatBytes)-1:0] == '0 && req_addr[KtAddrW-1:13] == '0);
    end
  end

  // SUBORDINATE
  // Beats come for any ID with an accepted address, in any order between IDs, with RLAST on
  // exactly the burst's final beat. The data of a beat names its ID and its index in the burst.
  logic ar_taken;
  logic r_taken;
  logic r_final;
  logic [Ids-1:0] outstanding;
  logic [7:0] burst_len[Ids];
  logic [7:0] burst_beats[Ids];

  assign ar_taken = arvalid && arready;
  assign r_taken = rvalid && rready;
  assign r_final = r_taken && burst_beats[rid] == burst_len[rid];
  assign rlast = burst_beats[rid] == burst_len[rid];
  assign rdata = DataW'({rid, burst_beats[rid][5:0]});

  always_comb begin
    if (rvalid) assume (rready && outstanding[rid]);
  end

  for (genvar i = 0; i < Ids; i++) begin : g_axi
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[i] <= 1'b0;
      end else if (ar_taken && arid == IdW'(i)) begin
        outstanding[i] <= 1'b1;
        burst_len[i] <= arlen;
        burst_beats[i] <= '0;
      end else if (r_taken && rid == IdW'(i)) begin
        burst_beats[i] <= burst_beats[i] + 1'b1;
        if (r_final) outstanding[i] <= 1'b0;
      end
    end
  end

  // BURST MODEL
  // As in kt_dma_rd_chk: a burst quiet for TIMEOUT cycles may have timed out, and one quiet for
  // TIMEOUT + 1 cycles has.
  logic [KtAddrW-1:0] next_addr;
  kt_rd_route_t next_route;
  logic [KtBeatsW-1:0] next_left;
  logic [KtBeatsW-1:0] left_after;  // once this cycle's address is counted
  logic request_aborted;
  logic ar_offered;
  logic ar_new;
  kt_rd_route_t ar_route_held;
  logic [QuietW-1:0] ar_quiet_held;
  kt_rd_route_t ar_route;
  logic [QuietW-1:0] ar_quiet;
  logic ar_late;
  logic [QuietW-1:0] quiet_limit;
  kt_rd_route_t burst_route[Ids];
  logic [QuietW-1:0] burst_quiet[Ids];
  logic [Ids-1:0] burst_failed;
  logic [Ids-1:0] burst_slow;
  logic [Ids-1:0] burst_late;
  logic [Ids-1:0] slow_now;
  logic [Ids-1:0] late_now;
  logic r_burst;
  logic r_clean;
  kt_rd_route_t r_route;
  logic expect_valid;
  logic expect_sure;
  logic expect_late;
  kt_rd_route_t expect_route;
  logic [DataW-1:0] expect_data;

  assign quiet_limit = QuietW'(timeout);
  assign left_after = ar_new ? next_left - KtBeatsW'(arlen) - 1'b1 : next_left;
  assign ar_new = arvalid && !ar_offered;
  assign ar_route = ar_offered ? ar_route_held : next_route;
  assign ar_quiet = ar_offered ? ar_quiet_held : QuietW'(1);
  assign ar_late = ar_quiet > quiet_limit;

  for (genvar i = 0; i < Ids; i++) begin : g_quiet
    assign slow_now[i] = burst_slow[i] || burst_quiet[i] >= quiet_limit;
    assign late_now[i] = burst_late[i] || burst_quiet[i] > quiet_limit;
  end

  assign r_burst = r_taken && outstanding[rid];
  assign r_clean = !burst_failed[rid] && !rresp[1];

  always_comb begin
    r_route = burst_route[rid];
    r_route.beat = burst_route[rid].beat + 6'(burst_beats[rid]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_left <= '0;
      request_aborted <= 1'b0;
      ar_offered <= 1'b0;
      expect_valid <= 1'b0;
      expect_sure <= 1'b0;
      expect_late <= 1'b0;
    end else begin
      if (req_valid && req.req_ready) begin
        next_addr <= req_addr;
        next_route <= req_route;
        next_left <= req_beats;
        request_aborted <= abort[req_route.tag];
      end else begin
        next_left <= left_after;
        if (ar_new) begin
          next_addr <= next_addr + (KtAddrW'(arlen) + 1'b1) * KtAddrW'(BeatBytes);
          next_route.beat <= next_route.beat + 6'(arlen) + 1'b1;
        end
        if (abort[next_route.tag]) request_aborted <= 1'b1;
      end
      ar_offered <= arvalid && !arready;
      if (arvalid) begin
        ar_route_held <= ar_route;
        ar_quiet_held <= (ar_quiet == '1) ? ar_quiet : ar_quiet + 1'b1;
      end
      expect_valid <= r_burst && r_clean && !late_now[rid];
      expect_sure <= r_burst && r_clean && !slow_now[rid];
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
        burst_late[i] <= ar_late;
      end else begin
        burst_quiet[i] <= beat ? QuietW'(1) :
            (burst_quiet[i] == '1) ? burst_quiet[i] : burst_quiet[i] + 1'b1;
        burst_slow[i] <= slow_now[i];
        burst_late[i] <= late_now[i];
        if (beat && !r_clean) burst_failed[i] <= 1'b1;
      end
    end
  end

  // DELIVERY, ONE CYCLE ON
  logic deliver_ok;
  logic deliver_sure;
  logic deliver_late;
  kt_rd_route_t deliver_route;
  logic [DataW-1:0] deliver_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver_ok <= 1'b0;
      deliver_sure <= 1'b0;
      deliver_late <= 1'b0;
    end else begin
      deliver_ok <= expect_valid && !abort[expect_route.tag];
      deliver_sure <= expect_sure && !abort[expect_route.tag];
      deliver_late <= expect_late;
    end
    deliver_route <= expect_route;
    deliver_data  <= expect_data;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_ar_continues : assert (!ar_new || (araddr == next_addr && 9'(arlen) < next_left));
      a_request_issued :
      assert (!(req_valid && req.req_ready) || left_after == '0 || request_aborted);
      a_ar_id_free : assert (!ar_taken || !outstanding[arid]);
      a_rsp_expected :
      assert (!req.rsp_valid || (deliver_ok && req.rsp_route == deliver_route &&
                                 req.rsp_data == deliver_data));
      a_beat_delivered : assert (!deliver_sure || req.rsp_valid);
      a_late_dropped : assert (!deliver_late || !req.rsp_valid);
    end
  end

  // REACH
  logic [Ids-1:0] late_ended;  // the ID's last burst timed out and has had its final beat
  logic split_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_ended <= '0;
      split_seen <= 1'b0;
    end else begin
      if (r_final && late_now[rid]) late_ended[rid] <= 1'b1;
      if (ar_taken) late_ended[arid] <= 1'b0;
      if (ar_new && 9'(arlen) + 1'b1 < next_left) split_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_late_dropped : cover (deliver_late);
      c_id_reused_after_late : cover (ar_taken && late_ended[arid]);
      c_split_delivered : cover (split_seen && deliver_sure && req.rsp_valid);
      c_all_ids : cover (outstanding == '1);
    end
  end

endmodule
