// Write ordering between jobs and status records on the write port of kt_mud.
module kt_tb_order_chk
  import kt_tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        wr_awvalid,
    input logic        wr_awready,
    input logic [ 3:0] wr_awid,
    input logic [39:0] wr_awaddr,
    input logic        wr_wvalid,
    input logic        wr_wready,
    input logic        wr_wlast,
    input logic        wr_bvalid,
    input logic        wr_bready,
    input logic [ 3:0] wr_bid
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  logic aw_hs, w_hs, b_hs;
  assign aw_hs = wr_awvalid && wr_awready;
  assign w_hs  = wr_wvalid && wr_wready;
  assign b_hs  = wr_bvalid && wr_bready;

  // BOOKKEEPING
  // Values are taken at the handshake edge and checked one cycle later, because the owner of an
  // address comes from the job registry and not from a signal.
  int          id_seq       [16];
  int          id_kind      [16];
  longint      id_aw_cycle  [16];  // address handshake of the burst on each ID
  longint      cycle;
  int unsigned status_count [int unsigned];
  longint      max_seq;
  longint      last_status;

  // A write is issued at its address handshake or at its first data beat, whichever comes first.
  // Data bursts begun ahead of their address wait here for the address that they follow.
  longint      w_ahead_first[$];  // first beat of each burst sent ahead of its address
  int unsigned aw_without_w;  // addresses whose data has not begun
  bit          w_in_burst;
  longint      status_issue [int unsigned];  // status record of each job
  longint      data_aw      [int unsigned][$];  // data bursts of each job
  longint      data_b       [int unsigned][$];  // their responses, 0 while none
  int          id_burst     [16];  // entry of the burst on each ID in those lists
  longint unsigned bursts_ahead = 0;  // kept over reset

  logic        aw_q;
  logic        aw_owned_q;
  logic        aw_status_q;
  logic        aw_first_line_q;
  longint      aw_seq_q;
  longint      max_before_q;
  longint      last_status_q;
  int unsigned open_q;  // data bursts of the job without B at the status issue and younger than TIMEOUT
  int unsigned status_before_q;
  logic        b_q;
  logic        b_known_q;
  logic        b_after_status_q;  // a data burst answered after its job's status was issued
  logic        aw_after_status_q;  // a data burst issued after its job's status

  // A write response that has timed out ends the wait for it, so a status record may follow while
  // that response is still missing. Such a burst is at least TIMEOUT cycles past its address
  // handshake at the status issue, and only younger bursts are held against the status.
  function automatic int unsigned open_at_issue(input int unsigned seq, input longint issue);
    int unsigned count = 0;
    if (data_aw.exists(seq))
      foreach (data_aw[seq][n])
        if ((data_b[seq][n] == 0 || data_b[seq][n] > issue) && issue - data_aw[seq][n] < longint'(axi_timeout))
          count++;
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      max_seq = -1;
      last_status = -1;
      status_count.delete();
      foreach (id_seq[i]) id_seq[i] = -1;
      w_ahead_first.delete();
      aw_without_w = 0;
      w_in_burst = 0;
      status_issue.delete();
      data_aw.delete();
      data_b.delete();
      aw_q <= 1'b0;
      b_q  <= 1'b0;
    end else begin
      cycle++;
      aw_q <= 1'b0;
      b_q  <= 1'b0;

      // write response
      if (b_hs) begin
        automatic int seq = id_seq[wr_bid];
        automatic bit late = 0;
        if (seq >= 0 && id_kind[wr_bid] != KindStatus) begin
          data_b[seq][id_burst[wr_bid]] = cycle;
          late = status_issue.exists(seq) && status_issue[seq] - id_aw_cycle[wr_bid] < longint'(axi_timeout);
        end
        b_q <= 1'b1;
        b_known_q <= seq >= 0;
        b_after_status_q <= late;
        id_seq[wr_bid] = -1;
      end

      // write address
      if (aw_hs) begin
        int kind;
        automatic int index = owner_of(wr_awaddr, kind);
        automatic int unsigned seq = (index >= 0) ? jobs[index].seq : 0;
        automatic longint issue = cycle;
        if (w_ahead_first.size() != 0) begin
          issue = w_ahead_first.pop_front();
          bursts_ahead++;
        end else aw_without_w++;
        aw_q <= 1'b1;
        aw_owned_q <= index >= 0;
        aw_status_q <= kind == KindStatus;
        aw_first_line_q <= index >= 0 && kind == KindStatus &&
            wr_awaddr[39:6] == jobs[index].status_addr[39:6];
        aw_seq_q <= seq;
        max_before_q <= max_seq;
        last_status_q <= last_status;
        open_q <= index >= 0 && kind == KindStatus ? open_at_issue(seq, issue) : 0;
        aw_after_status_q <= index >= 0 && kind != KindStatus && status_issue.exists(seq);
        status_before_q <= status_count.exists(seq) ? status_count[seq] : 0;
        if (index >= 0) begin
          // compared as signed, since max_seq starts at -1
          if (longint'(seq) > max_seq) max_seq = seq;
          if (kind == KindStatus) begin
            if (wr_awaddr[39:6] == jobs[index].status_addr[39:6]) begin
              status_count[seq] = (status_count.exists(seq) ? status_count[seq] : 0) + 1;
              last_status = seq;
              jobs[index].status_bursts++;
              status_issue[seq] = issue;
            end
          end
        end
        id_seq[wr_awid]  = index >= 0 ? int'(seq) : -1;
        id_kind[wr_awid] = kind;
        id_aw_cycle[wr_awid] = cycle;
        if (index >= 0 && kind != KindStatus) begin
          data_aw[seq].push_back(cycle);
          data_b[seq].push_back(0);
          id_burst[wr_awid] = data_aw[seq].size() - 1;
        end
      end

      // write data, after the address of the same edge
      if (w_hs) begin
        if (!w_in_burst) begin
          if (aw_without_w != 0) aw_without_w--;
          else w_ahead_first.push_back(cycle);
        end
        w_in_burst = !wr_wlast;
      end
    end
  end

  // ORDER
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q |-> aw_owned_q)
  else $error("[order] write burst outside every job's output buffers");

  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_owned_q |-> aw_seq_q >= max_before_q)
  else $error("[order] write of job %0d after a write of job %0d", aw_seq_q, max_before_q);

  a_status_after_b :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_status_q |-> open_q == 0)
  else $error("[order] status of job %0d issued with %0d data bursts unanswered", aw_seq_q, open_q);

  a_b_before_status :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) b_q |-> !b_after_status_q)
  else $error("[order] write response of a data burst after its job's status was issued");

  a_data_before_status :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_owned_q |-> !aw_after_status_q)
  else $error("[order] data burst of job %0d issued after its status", aw_seq_q);

  a_one_status :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_first_line_q |-> status_before_q == 0)
  else $error("[order] second status record for job %0d", aw_seq_q);

  a_status_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_first_line_q |-> aw_seq_q > last_status_q)
  else $error("[order] status of job %0d after the status of job %0d", aw_seq_q, last_status_q);

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n || reset_edge) b_q |-> b_known_q)
  else $error("[order] write response for an ID without a burst");

  // COVERAGE
  c_status :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_first_line_q);
  c_next_job :
  cover property (@(posedge clk) disable iff (!rst_n || reset_edge) aw_q && aw_owned_q && aw_seq_q > max_before_q &&
                  max_before_q >= 0);
endmodule
