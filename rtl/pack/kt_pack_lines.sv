// Line queue of the packer: whole 64-byte lines, written in bursts of consecutive lines.
module kt_pack_lines
  import kt_pkg::*;
  import kt_pack_pkg::*;
#(
    parameter int DEPTH     = 8,
    parameter int MAX_BURST = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [KtTags-1:0] abort,

    // LINES IN
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic [      KtTagW-1:0] in_tag,
    input  logic [     KtAddrW-1:0] in_addr,
    input  logic [   KtWrDataW-1:0] in_data,
    input  logic [PackGranules-1:0] in_granules,
    input  logic                    in_first,     // first line of a stream, opens a burst
    input  logic                    in_final,     // last line of a stream, closes its burst
    input  logic                    in_mark,      // returned with the line's data beat

    // BURST REQUESTS
    output logic                run_valid,
    output logic [  KtTagW-1:0] run_tag,
    output logic [ KtAddrW-1:0] run_addr,
    output logic [KtBeatsW-1:0] run_beats,
    input  logic                run_take,

    // DATA BEATS
    output logic                    data_valid,
    output logic [   KtWrDataW-1:0] data,
    output logic [PackGranules-1:0] data_granules,
    output logic                    data_last,
    output logic                    data_mark,
    input  logic                    data_pop,

    // OLDEST LINE OR BURST HELD
    output logic              held_valid,
    output logic [KtTagW-1:0] held_tag
);

  localparam int CountW = $clog2(DEPTH + 1);
  localparam int LenW = $clog2(MAX_BURST + 1);

  typedef struct packed {
    logic [KtTagW-1:0]       tag;
    logic [KtWrDataW-1:0]    data;
    logic [PackGranules-1:0] granules;
    logic                    close;
    logic                    mark;
  } line_t;

  typedef struct packed {
    logic [KtTagW-1:0]   tag;
    logic [KtAddrW-1:0]  addr;
    logic [KtBeatsW-1:0] beats;
  } burst_t;

  // OPEN BURST
  // A burst closes after MAX_BURST lines or on a final line. A burst left open
  // by an aborted job is abandoned, and its lines are dropped below. Its tag may
  // be reused before the queue sees it aborted, so a first line always opens a
  // new burst.
  logic                 open_q;
  logic   [ KtTagW-1:0] open_tag_q;
  logic   [KtAddrW-1:0] open_addr_q;
  logic   [   LenW-1:0] open_len_q;
  logic                 open_live;
  logic                 push;
  logic                 close;
  logic   [   LenW-1:0] len_new;
  burst_t               burst_new;
  logic                 line_push_ready;
  logic                 burst_push_ready;

  assign open_live = open_q && !in_first && !abort[open_tag_q] && (open_tag_q == in_tag);
  assign len_new = open_live ? open_len_q + 1'b1 : LenW'(1);
  assign close = in_final || (len_new == LenW'(MAX_BURST));
  assign in_ready = line_push_ready;
  assign push = in_valid && in_ready;

  assign burst_new = '{
          tag: in_tag,
          addr: open_live ? open_addr_q : in_addr,
          beats: KtBeatsW'(len_new)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
      open_addr_q <= '0;
      open_len_q <= '0;
    end else if (push) begin
      open_q <= !close;
      open_tag_q <= in_tag;
      open_len_q <= len_new;
      if (!open_live) open_addr_q <= in_addr;
    end
  end

  // LINE QUEUE
  line_t line_new;
  line_t line_head;
  logic line_valid;
  logic line_drop;
  logic line_pop;
  logic [CountW-1:0] line_count;

  assign line_new = '{
          tag: in_tag,
          data: in_data,
          granules: in_granules,
          close: close,
          mark: in_mark
      };

  kt_fifo #(
      .WIDTH($bits(line_t)),
      .DEPTH(DEPTH)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (line_push_ready),
      .in_data  (line_new),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data (line_head),
      .count    (line_count)
  );

  // BURST QUEUE
  // It has as many places as the line queue, and every burst in it owns at
  // least one queued line, so a closing push always finds room.
  burst_t burst_head;
  logic burst_valid;
  logic burst_drop;
  logic [CountW-1:0] burst_count;

  kt_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(DEPTH)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && close),
      .in_ready (burst_push_ready),
      .in_data  (burst_new),
      .out_valid(burst_valid),
      .out_ready(run_take || burst_drop),
      .out_data (burst_head),
      .count    (burst_count)
  );

  assign burst_drop = burst_valid && abort[burst_head.tag];
  assign run_valid = burst_valid && !abort[burst_head.tag];
  assign run_tag = burst_head.tag;
  assign run_addr = burst_head.addr;
  assign run_beats = burst_head.beats;

  // LINES OWED
  // Lines of requested bursts are owed to the write port and always sent. A
  // line of an aborted job is dropped only once nothing is owed, because the
  // owed lines are the oldest in the queue.
  logic [KtBeatsW:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (run_take ? (KtBeatsW + 1)'(burst_head.beats) : '0) - (KtBeatsW + 1)'(data_pop);
    end
  end

  assign line_drop = line_valid && (owed_q == '0) && abort[line_head.tag];
  assign line_pop = data_pop || line_drop;

  assign data_valid = line_valid && (owed_q != '0);
  assign data = line_head.data;
  assign data_granules = line_head.granules;
  assign data_last = line_head.close;
  assign data_mark = line_head.mark;

  // A burst is dropped no later than its lines, but it is counted as held too,
  // so that no burst of a job can outlive the job's abort.
  assign held_valid = line_valid || burst_valid;
  assign held_tag = line_valid ? line_head.tag : burst_head.tag;

  // the burst queue's room follows from the line queue's
  logic unused_counts;
  assign unused_counts = ^{burst_push_ready, burst_count, line_count};

endmodule
