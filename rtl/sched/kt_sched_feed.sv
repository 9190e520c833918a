// Feeds the small-matrix engine in window order with each subcarrier's inverse and Y rows.
module kt_sched_feed
  import kt_pkg::*;
  import kt_sched_pkg::*;
#(
    parameter  int Slots       = 64,
    parameter  int WindowWords = 1856,
    parameter  int Entries     = 32,  // half entries of eight rows
    parameter  int Symbols     = KtSymbols,  // Y rows of a subcarrier
    localparam int SlotW       = $clog2(Slots),
    localparam int WordW       = $clog2(WindowWords),
    localparam int EntryW      = $clog2(Entries),
    localparam int StoreW      = EntryW - 1 + KtLayerW
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                candidate,
    input  logic                                drop,
    input  logic           [         SlotW-1:0] free_slot,
    input  logic           [         WordW-1:0] slot_base,
    input  logic           [               4:0] slot_layers,
    input  logic           [        EntryW-1:0] slot_entry,
    input  logic signed    [      KtShiftW-1:0] entry_exp,
    input  logic                                entry_loaded,
    input  logic                                entry_failed,
    input  logic           [    KtStepErrW-1:0] entry_step_err,
    input  logic                                slot_promoted,
    output logic           [         SlotW-1:0] feed_slot,
    output logic                                busy,
    output logic                                drop_free,
    output logic                                idle_out,
    output logic                                sent_last,
    output logic                                want_window,
    input  logic                                grant,
    output logic           [         WordW-1:0] read_base,
    output logic           [   KtSchedSeqW-1:0] read_offset,
    input  kt_sched_half_t                      win_rd_data,
    output logic                                x_rd_en,  // wants the store's read port
    input  logic                                x_grant,
    output logic           [        StoreW-1:0] x_rd_addr,
    input  kt_sched_row_t                       x_rd_data,
    output logic                                x_done,
    output logic           [         SlotW-1:0] x_slot,
           kt_mat_if.src                        sme,
    output logic                                fifo_push,
    output logic                                fifo_ready
);

  localparam int HalfW = KtSchedHalfW;
  localparam int InfoW = $bits(kt_gram_info_t);
  localparam int SeqW = KtSchedSeqW;
  localparam int InfoWords = KtSchedInfoWords;
  localparam int FifoDepth = 4;
  localparam int FifoCountW = $clog2(FifoDepth + 1);

  // An entry of up to 8 layers takes half of a 16-row block, and a wider one an even-odd pair.
  function automatic logic [StoreW-1:0] row_addr(input logic [EntryW-1:0] target,
                                                 input logic [KtLayerW-1:0] row);
    return {target[EntryW-1:1], target[0] | row[KtLayerW-1], row[KtLayerW-2:0]};
  endfunction

  typedef struct packed {
    kt_eq_info_t         info;
    logic [5:0]          slot;
    logic                is_mf;
    logic [KtLayerW-1:0] row;
    logic                last;
    kt_sched_row_t       data;
  } sme_row_t;

  // Per subcarrier: the info words, U rows of X, then 12 rows of Y.
  typedef enum logic [1:0] {
    KT_FEED_INFO,
    KT_FEED_X,
    KT_FEED_Y
  } feed_phase_e;

  feed_phase_e phase;
  logic [SeqW-1:0] index;
  logic [4:0] layers;
  logic [EntryW-1:0] entry;
  logic [SlotW-1:0] current;
  logic start;
  logic row_start;
  logic issue;
  logic last_word;
  logic step;
  logic [1:0] pending;
  logic [FifoCountW-1:0] fifo_count;
  sme_row_t fifo_in;
  sme_row_t fifo_out;

  // A dropped subcarrier is released only once every earlier one has left, so that slots free
  // in order.
  assign idle_out = feed_slot == free_slot && fifo_count == '0 && pending == '0;
  assign start = !busy && candidate && !drop;
  assign drop_free = !busy && candidate && drop && idle_out;

  // Y word index i covers row i / 2 (wide) or i, starting after the A' rows
  assign row_start = phase == KT_FEED_X || (phase == KT_FEED_Y &&
      (!kt_sched_wide(layers) || !index[0]));
  assign issue = busy && (!row_start ||
      (fifo_count + FifoCountW'(pending) < FifoCountW'(FifoDepth)));
  assign want_window = issue && phase != KT_FEED_X;
  assign x_rd_en = issue && phase == KT_FEED_X;
  assign x_rd_addr = row_addr(entry, KtLayerW'(index));
  assign step = grant || x_grant;

  always_comb begin
    last_word = 1'b0;
    unique case (phase)
      KT_FEED_INFO: last_word = 1'b0;
      KT_FEED_X: last_word = 1'b0;
      default:
      last_word = index ==
          (kt_sched_wide(layers) ? SeqW'(2 * Symbols - 1) : SeqW'(Symbols - 1));
    endcase
  end

  // The phase is written under one enable from a two-way select, so that no unmatched phase
  // leaves an unknown default in the netlist's reference.
  logic phase_end;

  assign phase_end = (phase == KT_FEED_INFO && index == SeqW'(InfoWords - 1)) ||
      (phase == KT_FEED_X && index == SeqW'(layers) - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= KT_FEED_INFO;
    end else if (start || (step && phase_end)) begin
      phase <= start ? KT_FEED_INFO : (phase == KT_FEED_INFO) ? KT_FEED_X : KT_FEED_Y;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      index     <= '0;
      feed_slot <= '0;
    end else begin
      if (start) begin
        busy  <= 1'b1;
        index <= '0;
      end else if (step) begin
        index <= phase_end ? '0 : index + 1'b1;
        if (last_word) begin
          busy <= 1'b0;
          feed_slot <= feed_slot + 1'b1;
        end
      end
      if (drop_free) begin
        feed_slot <= feed_slot + 1'b1;
      end
    end
  end

  // The entry is released after its last X row, so its exponent and flags are kept here.
  logic signed [KtShiftW-1:0] x_exp;
  logic x_loaded;
  logic x_failed;
  logic [KtStepErrW-1:0] x_step_err;
  logic x_promoted;

  always_ff @(posedge clk) begin
    if (start) begin
      current   <= feed_slot;
      read_base <= slot_base;
      layers    <= slot_layers;
      entry     <= slot_entry;
      x_exp     <= entry_exp;
      x_loaded  <= entry_loaded;
      x_failed  <= entry_failed;
      x_step_err <= entry_step_err;
      x_promoted <= slot_promoted;
    end
  end

  // The last X row has been read, so the entry can be released.
  assign x_done = x_grant && index == SeqW'(layers) - 1'b1;
  assign x_slot = current;

  always_comb begin
    if (phase == KT_FEED_INFO) begin
      read_offset = index;
    end else begin
      read_offset = SeqW'(InfoWords) + index +
          (kt_sched_wide(layers) ? SeqW'(layers) << 1 : SeqW'(layers));
    end
  end

  // RETURNING WORDS
  logic ret_valid;
  feed_phase_e ret_phase;
  logic [SeqW-1:0] ret_index;
  logic [InfoW-1:0] info_words;
  kt_sched_half_t low_half;
  kt_eq_info_t info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      pending   <= '0;
    end else begin
      ret_valid <= step;
      pending   <= pending + 2'(step && row_start) - 2'(fifo_push);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      ret_phase <= phase;
      ret_index <= index;
    end
    if (ret_valid && ret_phase == KT_FEED_INFO) begin
      if (ret_index == '0) begin
        info_words[0+:HalfW] <= win_rd_data;
      end else begin
        info_words[InfoW-1:HalfW] <= win_rd_data[InfoW-HalfW-1:0];
      end
    end
    if (ret_valid && ret_phase == KT_FEED_Y) begin
      low_half <= win_rd_data;
    end
  end

  always_comb begin
    info.gram = kt_gram_info_t'(info_words);
    info.inv_exp = x_exp;
    info.loaded = x_loaded;
    info.failed = x_failed;
    info.promoted = x_promoted;
    info.step_err = x_step_err;
  end

  assign fifo_push = ret_valid && (ret_phase == KT_FEED_X ||
      (ret_phase == KT_FEED_Y && (!kt_sched_wide(layers) || ret_index[0])));

  always_comb begin
    logic [SeqW-1:0] y_row;
    y_row = kt_sched_wide(layers) ? ret_index >> 1 : ret_index;
    fifo_in.info = info;
    fifo_in.slot = 6'(current);
    fifo_in.is_mf = ret_phase == KT_FEED_Y;
    fifo_in.row = (ret_phase == KT_FEED_Y) ? KtLayerW'(y_row) : KtLayerW'(ret_index);
    fifo_in.last = ret_phase == KT_FEED_Y && y_row == SeqW'(Symbols - 1);
    if (ret_phase == KT_FEED_X) begin
      fifo_in.data = x_rd_data;
    end else begin
      fifo_in.data = kt_sched_row(win_rd_data, low_half, kt_sched_wide(layers));
    end
  end

  // SME FIFO
  kt_fifo #(
      .WIDTH($bits(sme_row_t)),
      .DEPTH(FifoDepth),
      .FLOP_MAX_BITS(FifoDepth * $bits(sme_row_t))
  ) u_sme_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_push),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(sme.valid),
      .out_ready(sme.ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign sme.info  = fifo_out.info;
  assign sme.slot  = fifo_out.slot;
  assign sme.is_mf = fifo_out.is_mf;
  assign sme.row   = fifo_out.row;
  assign sme.last  = fifo_out.last;
  assign sme.data  = fifo_out.data;
  assign sent_last = sme.valid && sme.ready && sme.last;

endmodule
