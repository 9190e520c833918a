// AXI4 read channel checker for one manager port of kt_mud.
module kt_tb_axi_rd_chk #(
    parameter string NAME = "rd",
    parameter int unsigned DATA_W = 512,
    parameter logic [2:0] SIZE = 3'b110,
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter logic [3:0] CACHE = 4'b0011,
    parameter logic [2:0] PROT = 3'b000,
    parameter bit RREADY_ALWAYS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              arvalid,
    input logic              arready,
    input logic [       3:0] arid,
    input logic [      39:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic [       3:0] arcache,
    input logic [       2:0] arprot,
    input logic              rvalid,
    input logic              rready,
    input logic [       3:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  localparam int unsigned BYTES = DATA_W / 8;

  logic                  busy                                                    [16];
  logic            [7:0] len                                                     [16];
  logic            [7:0] beats                                                   [16];
  longint unsigned       age                                                     [16];
  longint unsigned       next_age;
  int unsigned           outstanding;
  logic                  last_open;  // previous beat left its burst unfinished
  logic            [3:0] last_id;
  longint unsigned       seen_out_of_order = 0;  // event counts, kept over reset
  longint unsigned       seen_interleave = 0;
  longint unsigned       seen_backpressure = 0;
  bit                    rlast_faults_planted = 0;  // the memory breaks RLAST on purpose
  bit                    stray_beats_planted = 0;  // the memory sends beats for no burst on purpose

  logic ar_hs, r_hs, r_done, crosses_4k, oldest, interleaved;

  assign ar_hs  = arvalid && arready;
  assign r_hs   = rvalid && rready;
  assign r_done = r_hs && rlast && busy[rid];

  always_comb begin
    automatic logic [12:0] first = {1'b0, araddr[11:0] & ~12'(BYTES - 1)};
    crosses_4k = 32'(first) + (32'(arlen) + 1) * BYTES > 4096;
  end

  always_comb begin
    oldest = 1'b1;
    for (int i = 0; i < 16; i++) if (busy[i] && age[i] < age[rid]) oldest = 1'b0;
  end

  assign interleaved = r_hs && last_open && rid != last_id;

  // TRACKING
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) busy[i] <= 1'b0;
      outstanding <= 0;
      next_age <= 0;
      last_open <= 1'b0;
    end else begin
      if (r_done && !oldest) seen_out_of_order <= seen_out_of_order + 1;
      if (interleaved) seen_interleave <= seen_interleave + 1;
      if ((arvalid && !arready) || (rvalid && !rready)) seen_backpressure <= seen_backpressure + 1;
      if (r_hs && busy[rid]) begin
        beats[rid] <= beats[rid] + 1;
        if (rlast) busy[rid] <= 1'b0;
        last_open <= !rlast;
        last_id   <= rid;
      end
      if (ar_hs) begin
        busy[arid] <= 1'b1;
        len[arid] <= arlen;
        beats[arid] <= 0;
        age[arid] <= next_age;
        next_age <= next_age + 1;
      end
      outstanding <= outstanding + 32'(ar_hs) - 32'(r_done);
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !arvalid && !arready && !rvalid && !rready)
  else $fatal(1, "[%s] VALID or READY high during reset", NAME);

  // ADDRESS CHANNEL
  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !$isunknown(
      {arvalid, rready}
  ) && (!arvalid || !$isunknown(
      {arid, araddr, arlen, arsize, arburst}
  )))
  else $fatal(1, "[%s] unknown value on AR or RREADY", NAME);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else $fatal(1, "[%s] AR dropped or changed before ARREADY", NAME);

  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) arvalid |-> arsize == SIZE && arburst == 2'b01)
  else $fatal(1, "[%s] ARSIZE %b or ARBURST %b not allowed", NAME, arsize, arburst);

  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) arvalid |-> arcache == CACHE && arprot == PROT)
  else $fatal(1, "[%s] ARCACHE %b or ARPROT %b not allowed", NAME, arcache, arprot);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) arvalid |-> !crosses_4k)
  else $fatal(1, "[%s] burst at %h length %0d crosses 4 KB", NAME, araddr, arlen + 1);

  a_ar_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) ar_hs |-> outstanding - 32'(r_done) < MAX_OUTSTANDING)
  else $fatal(1, "[%s] more than %0d bursts outstanding", NAME, MAX_OUTSTANDING);

  // An ID that completes on the same edge may be issued again.
  a_ar_id_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) ar_hs |-> !busy[arid] || (r_done && rid == arid))
  else $fatal(1, "[%s] ARID %0d reused while outstanding", NAME, arid);

  // READ DATA CHANNEL
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) !$isunknown(
      {rvalid, arready}
  ) && (!rvalid || !$isunknown(
      {rid, rresp, rlast}
  )))
  else $fatal(1, "[%s] unknown value on R or ARREADY", NAME);

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $fatal(1, "[%s] R dropped or changed before RREADY", NAME);

  // RREADY may not stall once the block is out of reset.
  if (RREADY_ALWAYS) begin : g_rready
    a_r_ready :
    assert property (@(posedge clk) disable iff (!rst_n || reset_edge) $past(rst_n) |-> rready)
    else $fatal(1, "[%s] RREADY low out of reset", NAME);
  end

  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) r_hs && !stray_beats_planted |-> busy[rid])
  else $fatal(1, "[%s] read data for RID %0d with no burst outstanding", NAME, rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) r_hs && busy[rid] && !rlast_faults_planted |->
                   rlast == (beats[rid] == len[rid]))
  else
    $fatal(
        1,
        "[%s] RLAST %b on beat %0d of %0d for RID %0d",
        NAME,
        rlast,
        beats[rid] + 1,
        len[rid] + 1,
        rid
    );

  // COVERAGE
  c_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) r_done && !oldest);
  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) interleaved);
  c_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) arvalid && !arready);
  c_r_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) rvalid && !rready);
  c_r_gap :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) !rvalid && outstanding != 0);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) outstanding == MAX_OUTSTANDING);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) r_hs && rresp[1]);
endmodule
