// AXI4 write channel checker for the write manager port of kt_mud.
module kt_tb_axi_wr_chk #(
    parameter string NAME = "wr",
    parameter int unsigned DATA_W = 512,
    parameter logic [2:0] SIZE = 3'b110,
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter logic [3:0] CACHE = 4'b0011,
    parameter logic [2:0] PROT = 3'b000
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [         3:0] awid,
    input logic [        39:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic [         3:0] bid,
    input logic [         1:0] bresp
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  localparam int unsigned BYTES = DATA_W / 8;

  logic                  busy        [ 16];  // AW accepted, B not yet
  logic                  data_done   [ 16];  // WLAST of that burst accepted
  longint unsigned       age         [ 16];
  longint unsigned       next_age;
  int unsigned           outstanding;

  // Accepted AWs whose data is not complete, oldest at rd_ptr.
  logic            [7:0] ring_len    [256];
  logic            [3:0] ring_id     [256];
  logic [7:0] wr_ptr, rd_ptr, ring_count;
  logic            [7:0] beat;
  int unsigned           w_ahead;  // W bursts completed before their AW was accepted
  logic            [7:0] ahead_len;  // AWLEN that the burst ahead implies

  longint unsigned       seen_out_of_order = 0;  // event counts, kept over reset
  longint unsigned       seen_backpressure = 0;

  logic aw_hs, w_hs, b_hs, b_done, w_done, crosses_4k, oldest, len_known;
  logic [7:0] exp_len;
  logic [3:0] exp_id;

  assign aw_hs      = awvalid && awready;
  assign w_hs       = wvalid && wready;
  assign b_hs       = bvalid && bready;
  assign b_done     = b_hs && busy[bid];
  assign ring_count = wr_ptr - rd_ptr;
  assign exp_len    = (ring_count != 0) ? ring_len[rd_ptr] : awlen;
  assign exp_id     = (ring_count != 0) ? ring_id[rd_ptr] : awid;
  assign len_known  = ring_count != 0 || awvalid;

  // Data ahead of its address is delimited by WLAST until the AW shows its length.
  assign w_done     = w_hs && (len_known ? beat == exp_len : wlast);

  always_comb begin
    automatic logic [12:0] first = {1'b0, awaddr[11:0] & ~12'(BYTES - 1)};
    crosses_4k = 32'(first) + (32'(awlen) + 1) * BYTES > 4096;
  end

  always_comb begin
    oldest = 1'b1;
    for (int i = 0; i < 16; i++) if (busy[i] && age[i] < age[bid]) oldest = 1'b0;
  end

  // TRACKING
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) begin
        busy[i] <= 1'b0;
        data_done[i] <= 1'b0;
      end
      outstanding <= 0;
      next_age <= 0;
      wr_ptr <= 0;
      rd_ptr <= 0;
      beat <= 0;
      w_ahead <= 0;
    end else begin
      automatic int unsigned ahead = w_ahead;
      if (b_done && !oldest) seen_out_of_order <= seen_out_of_order + 1;
      if ((awvalid && !awready) || (wvalid && !wready) || (bvalid && !bready))
        seen_backpressure <= seen_backpressure + 1;

      if (b_done) begin
        busy[bid] <= 1'b0;
        data_done[bid] <= 1'b0;
      end

      if (w_hs) beat <= w_done ? 8'd0 : beat + 1;
      if (w_done) begin
        if (ring_count != 0) begin
          data_done[exp_id] <= 1'b1;
          rd_ptr <= rd_ptr + 1;
        end else begin
          ahead++;
          ahead_len <= beat;
        end
      end

      if (aw_hs) begin
        busy[awid] <= 1'b1;
        age[awid]  <= next_age;
        next_age   <= next_age + 1;
        if (ahead != 0) begin
          ahead--;
          data_done[awid] <= 1'b1;
        end else begin
          ring_len[wr_ptr] <= awlen;
          ring_id[wr_ptr] <= awid;
          wr_ptr <= wr_ptr + 1;
          data_done[awid] <= 1'b0;
        end
      end
      w_ahead <= ahead;
      outstanding <= outstanding + 32'(aw_hs) - 32'(b_done);
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |=> !awvalid && !awready && !wvalid && !wready && !bvalid && !bready)
  else $fatal(1, "[%s] VALID or READY high during reset", NAME);

  // ADDRESS CHANNEL
  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !$isunknown(
      {awvalid, wvalid, bready}
  ) && (!awvalid || !$isunknown(
      {awid, awaddr, awlen, awsize, awburst}
  )))
  else $fatal(1, "[%s] unknown value on AW, WVALID or BREADY", NAME);

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $fatal(1, "[%s] AW dropped or changed before AWREADY", NAME);

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) awvalid |-> awsize == SIZE && awburst == 2'b01)
  else $fatal(1, "[%s] AWSIZE %b or AWBURST %b not allowed", NAME, awsize, awburst);

  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) awvalid |-> awcache == CACHE && awprot == PROT)
  else $fatal(1, "[%s] AWCACHE %b or AWPROT %b not allowed", NAME, awcache, awprot);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) awvalid |-> !crosses_4k)
  else $fatal(1, "[%s] burst at %h length %0d crosses 4 KB", NAME, awaddr, awlen + 1);

  a_aw_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_hs |-> outstanding - 32'(b_done) < MAX_OUTSTANDING)
  else $fatal(1, "[%s] more than %0d bursts outstanding", NAME, MAX_OUTSTANDING);

  a_aw_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_hs |-> !busy[awid] || (b_done && bid == awid))
  else $fatal(1, "[%s] AWID %0d reused while outstanding", NAME, awid);

  // WRITE DATA CHANNEL
  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !wvalid || !$isunknown(
      {wstrb, wlast}
  ))
  else $fatal(1, "[%s] unknown value on W", NAME);

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $fatal(1, "[%s] W dropped or changed before WREADY", NAME);

  // Write data may lead its AW handshake by the beats of one burst at most.
  a_w_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) wvalid |-> ring_count != 0 || w_ahead == 0)
  else $fatal(1, "[%s] write data more than one burst ahead of its address", NAME);

  a_w_ahead_len :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge)
    aw_hs && ring_count == 0 |-> (w_ahead != 0) ? awlen == ahead_len : beat <= awlen)
  else
    $fatal(
        1,
        "[%s] AWLEN %0d disagrees with the %0d beats sent ahead",
        NAME,
        awlen,
        (w_ahead != 0) ? ahead_len + 1 : beat
    );

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) w_hs && len_known |-> wlast == (beat == exp_len))
  else $fatal(1, "[%s] WLAST %b on beat %0d of %0d", NAME, wlast, beat + 1, exp_len + 1);

  // WRITE RESPONSE CHANNEL
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !$isunknown(
      {awready, wready, bvalid}
  ) && (!bvalid || !$isunknown(
      {bid, bresp}
  )))
  else $fatal(1, "[%s] unknown value on B, AWREADY or WREADY", NAME);

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $fatal(1, "[%s] B dropped or changed before BREADY", NAME);

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) b_hs |-> busy[bid] && data_done[bid])
  else $fatal(1, "[%s] write response for BID %0d with no burst awaiting one", NAME, bid);

  // COVERAGE
  c_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) b_done && !oldest);
  c_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) awvalid && !awready);
  c_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) wvalid && !wready);
  c_b_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) bvalid && !bready);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) outstanding == MAX_OUTSTANDING);
  c_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) w_hs && wstrb != '1);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) b_hs && bresp[1]);
endmodule
