// Window word layout shared by the scheduler's blocks.
package kt_sched_pkg;
  import kt_pkg::*;

  localparam int KtSchedLanes = KtMaxLayers;
  localparam int KtSchedHalfLanes = KtSchedLanes / 2;
  localparam int KtSchedHalfW = KtSchedHalfLanes * $bits(kt_cm18_t);
  localparam int KtSchedSeqW = 6;  // word index within a subcarrier, below 58
  localparam int KtSchedInfoWords = 2;

  typedef logic [KtSchedHalfW-1:0] kt_sched_half_t;
  typedef kt_cm18_t [KtSchedLanes-1:0] kt_sched_row_t;

  // A subcarrier takes two info words, then its A' and Y rows, each one word (U <= 8) or two.
  function automatic logic kt_sched_wide(input logic [4:0] layers);
    return layers > 5'(KtSchedHalfLanes);
  endfunction

  function automatic logic [KtSchedSeqW-1:0] kt_sched_slot_words(
      input logic [4:0] layers, input logic [KtSchedSeqW-1:0] symbols);
    logic [KtSchedSeqW-1:0] rows;
    rows = KtSchedSeqW'(layers) + symbols;
    return KtSchedSeqW'(KtSchedInfoWords) + (kt_sched_wide(layers) ? rows << 1 : rows);
  endfunction

  // words of the info and A' rows, less one
  function automatic logic [KtSchedSeqW-1:0] kt_sched_matrix_end(input logic [4:0] layers);
    return KtSchedSeqW'(KtSchedInfoWords) - 1'b1 +
        (kt_sched_wide(layers) ? KtSchedSeqW'(layers) << 1 : KtSchedSeqW'(layers));
  endfunction

  // word w >= 2 is half w[0] of row (w - 2) / 2 for wide rows, row w - 2 otherwise
  function automatic logic [KtLayerW-1:0] kt_sched_word_row(input logic [KtSchedSeqW-1:0] word,
                                                            input logic wide);
    logic [KtSchedSeqW-1:0] offset;
    offset = word - KtSchedSeqW'(KtSchedInfoWords);
    return KtLayerW'(wide ? offset >> 1 : offset);
  endfunction

  // matrix row from its window words: the upper half of a wide row follows the lower half
  function automatic kt_sched_row_t kt_sched_row(input kt_sched_half_t high, input kt_sched_half_t low,
                                                 input logic wide);
    kt_sched_row_t row;
    row = '0;
    if (wide) begin
      row = {high, low};
    end else begin
      row[0+:KtSchedHalfLanes] = high;
    end
    return row;
  endfunction

endpackage
