// Scheduler input: takes Gram rows into newly allocated window slots.
module kt_sched_input
  import kt_pkg::*;
  import kt_sched_pkg::*;
#(
    parameter  int Slots       = 64,
    parameter  int WindowWords = 1856,
    parameter  int Symbols     = KtSymbols,  // Y rows of a subcarrier
    localparam int SlotW       = $clog2(Slots),
    localparam int WordW       = $clog2(WindowWords),
    localparam int UsedW       = $clog2(WindowWords + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
           kt_mat_if.dst                        gram,
    input  logic           [        KtTags-1:0] abort,
    input  logic                                slot_full,
    input  logic           [         UsedW-1:0] used_words,
    input  logic           [         SlotW-1:0] alloc_slot,
    output logic                                alloc_event,
    output logic           [         WordW-1:0] alloc_word,
    output logic           [   KtSchedSeqW-1:0] need_words,
    output logic           [        KtTagW-1:0] hold_tag,
    output logic           [          KtScW-1:0] hold_sc,
    output logic           [               4:0] hold_layers,
    output logic                                hold_valid,
    output logic                                hold_stall,
    output logic                                can_alloc,
    output logic                                close_event,
    output logic                                close_drop,
    output logic           [         SlotW-1:0] close_slot,
    output logic                                win_wr_en,
    output logic           [         WordW-1:0] win_wr_addr,
    output kt_sched_half_t                      win_wr_data
);

  localparam int HalfW = KtSchedHalfW;
  localparam int HalfLanes = KtSchedHalfLanes;
  localparam logic [KtSchedSeqW-1:0] YRows = KtSchedSeqW'(Symbols);

  function automatic logic [WordW-1:0] ring_add(input logic [WordW-1:0] base,
                                                input logic [KtSchedSeqW-1:0] offset);
    logic [WordW:0] sum;
    sum = (WordW + 1)'(base) + (WordW + 1)'(offset);
    if (sum >= (WordW + 1)'(WindowWords)) begin
      sum = sum - (WordW + 1)'(WindowWords);
    end
    return WordW'(sum);
  endfunction

  // HOLDING REGISTER
  kt_gram_info_t          hold_info;
  logic                   hold_last;
  logic                   hold_start;
  kt_sched_row_t          hold_data;
  logic          [   1:0] hold_beat;
  logic                   hold_done;
  logic                   hold_drop;
  logic                   open;  // a subcarrier is being written
  logic          [SlotW-1:0] open_slot;
  logic       [KtTagW-1:0] open_tag;
  logic          [WordW-1:0] write_word;
  logic          [   1:0] hold_beats;
  logic   [2*HalfW-1:0] info_words;

  assign hold_tag = hold_info.flags.tag;
  assign hold_sc = hold_info.flags.sc;
  assign hold_layers = hold_info.flags.layers;
  assign hold_drop = abort[hold_info.flags.tag];
  assign hold_beats = (hold_start ? 2'd2 : 2'd0) + (kt_sched_wide(hold_layers) ? 2'd1 : 2'd0);
  assign need_words = kt_sched_slot_words(hold_layers, YRows);
  assign can_alloc = !slot_full &&
      (UsedW'(WindowWords) - used_words >= UsedW'(need_words));
  assign hold_stall = hold_valid && !hold_drop && hold_start && hold_beat == '0 && !can_alloc;
  assign hold_done = hold_valid && (hold_drop || (!hold_stall && hold_beat == hold_beats));
  assign gram.ready = !hold_valid || hold_done;
  assign alloc_event = hold_valid && !hold_drop && hold_start && hold_beat == '0 && can_alloc;
  assign info_words = (2 * HalfW)'(hold_info);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_beat  <= '0;
    end else begin
      if (gram.valid && gram.ready) begin
        hold_valid <= 1'b1;
        hold_beat  <= '0;
      end else if (hold_done) begin
        hold_valid <= 1'b0;
      end else if (hold_valid && !hold_stall) begin
        hold_beat <= hold_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gram.valid && gram.ready) begin
      hold_info  <= gram.info;
      hold_last  <= gram.last;
      hold_start <= !open || close_event;
      hold_data  <= gram.data;
    end
  end

  // CLOSE
  // Rows of an aborted job are dropped. An open subcarrier of an aborted job is closed at once,
  // because its remaining rows may never arrive.
  always_comb begin
    close_event = 1'b0;
    close_drop  = 1'b0;
    close_slot  = open_slot;
    if (open && abort[open_tag]) begin
      close_event = 1'b1;
      close_drop  = 1'b1;
    end else if (open && hold_valid && !hold_drop && hold_last && hold_beat == hold_beats) begin
      close_event = 1'b1;
    end
  end

  // WINDOW WRITE
  // The write address comes straight from registers, because it reaches the
  // address pins of every window macro. It is formed a cycle early from the
  // next holding state: the first word of a subcarrier at alloc_word, any
  // other at write_word. A first word is written only in an allocation, so
  // the address equals that of the allocation whenever a word is written.
  // The port and the next-word adder each have a copy of the register.
  (* keep *) logic [WordW-1:0] port_addr;
  (* keep *) logic [WordW-1:0] own_addr;
  logic [1:0] beat_next;
  logic start_next;
  logic [WordW-1:0] alloc_next;
  logic [WordW-1:0] write_next;
  logic [WordW-1:0] addr_next;

  always_comb begin
    beat_next  = hold_beat;
    start_next = hold_start;
    if (gram.valid && gram.ready) begin
      beat_next  = '0;
      start_next = !open || close_event;
    end else if (!hold_done && hold_valid && !hold_stall) begin
      beat_next = hold_beat + 1'b1;
    end
  end

  assign alloc_next = alloc_event ? ring_add(alloc_word, need_words) : alloc_word;
  assign write_next = win_wr_en ? ring_add(own_addr, KtSchedSeqW'(1)) : write_word;
  assign addr_next = (start_next && beat_next == '0) ? alloc_next : write_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_addr <= '0;
      own_addr  <= '0;
    end else begin
      port_addr <= addr_next;
      own_addr  <= addr_next;
    end
  end

  always_comb begin
    win_wr_en   = hold_valid && !hold_drop && !hold_stall;
    win_wr_addr = port_addr;
    if (hold_start && hold_beat < 2'd2) begin
      win_wr_data = hold_beat[0] ? info_words[HalfW+:HalfW] : info_words[0+:HalfW];
    end else if (hold_beat == hold_beats && kt_sched_wide(hold_layers)) begin
      win_wr_data = hold_data[HalfLanes+:HalfLanes];
    end else begin
      win_wr_data = hold_data[0+:HalfLanes];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_slot <= '0;
      open_tag <= '0;
      alloc_word <= '0;
      write_word <= '0;
    end else begin
      if (close_event) begin
        open <= 1'b0;
      end
      if (alloc_event) begin
        open <= 1'b1;
        open_slot <= alloc_slot;
        open_tag <= hold_info.flags.tag;
      end
      alloc_word <= alloc_next;
      write_word <= write_next;
    end
  end

endmodule
