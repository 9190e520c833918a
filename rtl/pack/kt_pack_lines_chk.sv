// Assertions for kt_pack_lines, attached by bind.
module kt_pack_lines_chk
  import kt_pkg::*;
#(
    parameter  int DEPTH  = 8,
    localparam int PtrW   = $clog2(DEPTH),
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  KtTags-1:0] abort,
    input logic                run_valid,
    input logic                run_take,
    input logic [  KtTagW-1:0] run_tag,
    input logic [KtBeatsW-1:0] run_beats,
    input logic                data_valid,
    input logic                data_pop,
    input logic                data_last,
    input logic [  KtTagW-1:0] head_tag   // tag of the line at the head of the queue
);

  // TAKEN BURSTS
  // Each taken burst owns at least one queued line, so DEPTH entries hold every burst not yet sent.
  logic [KtTagW-1:0] taken_tag[DEPTH];
  logic [KtBeatsW-1:0] taken_left[DEPTH];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] taken_count;
  logic head_done;

  function automatic logic [PtrW-1:0] next(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_done = data_pop && (taken_left[read_ptr] == KtBeatsW'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      taken_count <= '0;
    end else begin
      if (run_take) begin
        write_ptr <= next(write_ptr);
      end
      if (head_done) begin
        read_ptr <= next(read_ptr);
      end
      taken_count <= taken_count + CountW'(run_take) - CountW'(head_done);
    end
  end

  always_ff @(posedge clk) begin
    if (run_take) begin
      taken_tag[write_ptr]  <= run_tag;
      taken_left[write_ptr] <= run_beats;
    end
    if (data_pop && !head_done) begin
      taken_left[read_ptr] <= taken_left[read_ptr] - 1'b1;
    end
  end

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  a_take_offered :
  assert property (run_take |-> run_valid && !abort[run_tag] && (run_beats != '0));

  a_taken_room :
  assert property (run_take |-> (taken_count < CountW'(DEPTH)) || head_done);

  a_pop_shown :
  assert property (data_pop |-> data_valid);

  // A line ahead of the owed ones, such as one of an aborted job whose burst never closed,
  // would be sent as the data of a later burst.
  a_beat_of_oldest_burst :
  assert property (data_pop |-> (taken_count != '0) && (head_tag == taken_tag[read_ptr]));

  a_last_closes_burst :
  assert property (data_pop |-> data_last == (taken_left[read_ptr] == KtBeatsW'(1)));

endmodule
