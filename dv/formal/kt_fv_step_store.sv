// Formal harness that follows one freely chosen entry of P through kt_sme_step_store.
module kt_fv_step_store
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    parameter int Row = -1,  // the followed entry, free where negative
    parameter int Col = -1
) (
    input logic clk,
    input logic rst_n,

    input logic start,

    // R' entries
    input logic                                   r_write,
    input logic     [StepLanes-1:0]               r_write_ok,
    input logic     [StepLanes-1:0]               r_write_end,
    input logic     [StepLanes-1:0][KtLayerW-1:0] r_write_row,
    input logic     [StepLanes-1:0][KtLayerW-1:0] r_write_col,
    input kt_cm18_t [StepLanes-1:0]               r_write_data_in,

    // P entries
    input logic                                   p_write,
    input logic     [StepLanes-1:0]               p_write_ok,
    input logic                                   p_write_buffer,
    input logic     [StepLanes-1:0][KtLayerW-1:0] p_write_row,
    input logic     [StepLanes-1:0][KtLayerW-1:0] p_write_col,
    input logic     [StepLanes-1:0]               p_write_end,
    input logic                                   p_write_first,
    input logic     [StepLanes-1:0]               p_write_bit,

    // conj(W) rows
    input logic                w_write,
    input logic [KtLayerW-1:0] w_write_row,
    input kt_row_t             w_write_data,

    // operand reads
    input logic                                 r_read,
    input logic                                 w_read,
    input logic                                 read_split,
    input logic [StepLanes-1:0]                 read_ok,
    input logic [StepLanes-1:0][KtLayerW-1:0]   read_row,
    input logic [StepLanes-1:0][KtLayerW-1:0]   read_col,

    // rows of P
    input logic                pass_read,
    input logic                pass_buffer,
    input logic [KtLayerW-1:0] pass_row,
    input logic                out_read,
    input logic                out_buffer,
    input logic [KtLayerW-1:0] out_row,

    // the entry followed, taken in the first cycle
    input logic                pick_buffer,
    input logic [KtLayerW-1:0] pick_row,
    input logic [KtLayerW-1:0] pick_col
);

  logic followed_buffer;
  logic [KtLayerW-1:0] followed_row;
  logic [KtLayerW-1:0] followed_col;
  kt_cm18_t r_write_data[StepLanes];
  kt_cp_t p_write_data[StepLanes];
  logic [StepCountW-1:0] rows_done;
  logic [StepCountW-1:0] p_rows_written;
  kt_row_t r_rows[StepLanes];
  kt_row_t w_columns[StepLanes];
  kt_cp_t pass_raw[KtMaxLayers];
  kt_cp_t out_raw[KtMaxLayers];

  // The store moves entries of P without looking at them, so only the
  // followed entry carries a value: a free bit repeated across its width.
  // Every other entry is written as zero, and an entry read from the wrong
  // place then shows.
  always_comb begin
    for (int l = 0; l < StepLanes; l++) begin
      r_write_data[l] = r_write_data_in[l];
      p_write_data[l] = '0;
      if (p_write_row[l] == followed_row && p_write_col[l] == followed_col) begin
        p_write_data[l] = {$bits(kt_cp_t){p_write_bit[l]}};
      end
    end
  end

  kt_sme_step_store u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .r_write       (r_write),
      .r_write_ok    (r_write_ok),
      .r_write_end   (r_write_end),
      .r_write_row   (r_write_row),
      .r_write_col   (r_write_col),
      .r_write_data  (r_write_data),
      .rows_done     (rows_done),
      .p_write       (p_write),
      .p_write_ok    (p_write_ok),
      .p_write_buffer(p_write_buffer),
      .p_write_row   (p_write_row),
      .p_write_col   (p_write_col),
      .p_write_end   (p_write_end),
      .p_write_first (p_write_first),
      .p_write_data  (p_write_data),
      .p_rows_written(p_rows_written),
      .w_write       (w_write),
      .w_write_row   (w_write_row),
      .w_write_data  (w_write_data),
      .r_read        (r_read),
      .w_read        (w_read),
      .read_split    (read_split),
      .read_ok       (read_ok),
      .read_row      (read_row),
      .read_col      (read_col),
      .r_rows        (r_rows),
      .w_columns     (w_columns),
      .pass_read     (pass_read),
      .pass_buffer   (pass_buffer),
      .pass_row      (pass_row),
      .pass_raw      (pass_raw),
      .out_read      (out_read),
      .out_buffer    (out_buffer),
      .out_row       (out_row),
      .out_raw       (out_raw)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // FOLLOWED ENTRY
  // Entry (row, col) of the upper triangle in one buffer.
  logic [KtLayerW-1:0] picked_row;
  logic [KtLayerW-1:0] picked_col;

  always_ff @(posedge clk) begin
    if (!started) begin
      followed_buffer <= pick_buffer;
      picked_row <= pick_row;
      picked_col <= pick_col;
    end
  end

  assign followed_row = Row >= 0 ? KtLayerW'(Row) : picked_row;
  assign followed_col = Col >= 0 ? KtLayerW'(Col) : picked_col;

  always_comb begin
    if (started) assume (followed_row <= followed_col);
  end

  // ROWS OF A TERM
  // Rows finish in order, the highest row ended so far counting, and are
  // written to the banks one per cycle after they finish.
  logic [StepCountW-1:0] finished;
  logic [StepCountW-1:0] written;
  logic term_open;
  logic term_buffer;
  logic row_write;
  logic [KtLayerW-1:0] row_written;
  logic end_seen;
  logic [StepCountW-1:0] end_next;

  assign row_write = written < finished;
  assign row_written = written[KtLayerW-1:0];

  always_comb begin
    end_seen = 1'b0;
    end_next = '0;
    for (int l = 0; l < StepLanes; l++) begin
      if (p_write && p_write_ok[l] && p_write_end[l]) begin
        end_seen = 1'b1;
        end_next = StepCountW'(p_write_row[l]) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished <= '0;
      written <= '0;
      term_open <= 1'b0;
    end else begin
      if (p_write && p_write_first) begin
        written <= '0;
        term_open <= 1'b1;
      end else if (row_write) begin
        written <= written + 1'b1;
      end
      if (end_seen) begin
        finished <= end_next;
      end else if (p_write && p_write_first) begin
        finished <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_write && p_write_first) term_buffer <= p_write_buffer;
  end

  // RULES OF THE COMPUTE SIDE
  // The same rules as a_p_line_free and a_p_term_drained of kt_sme_step_chk,
  // with rows ended in lane order, no entry for a finished row, and a first
  // group that stays within the first four rows.
  always_comb begin
    if (rst_n && p_write) begin
      assume (p_write_first || term_open);
      assume (!p_write_first || written == finished);
      for (int l = 0; l < StepLanes; l++) begin
        if (p_write_ok[l]) begin
          if (p_write_first) begin
            assume (p_write_row[l] < KtLayerW'(4));
          end else begin
            assume (StepCountW'(p_write_row[l]) >= finished);
            assume (StepCountW'(p_write_row[l]) < written + (row_write ? StepCountW'(5) : StepCountW'(4)));
          end
        end
        for (int m = l + 1; m < StepLanes; m++) begin
          if (p_write_ok[l] && p_write_end[l] && p_write_ok[m] && p_write_end[m]) begin
            assume (p_write_row[l] < p_write_row[m]);
          end
        end
      end
    end
  end

  // Each buffer serves the copy into W or the output in a cycle, not both.
  always_comb begin
    if (rst_n) assume (!(pass_read && out_read && pass_buffer == out_buffer));
  end

  // FOLLOWED ENTRY IN ITS LINE AND IN ITS BUFFER
  // The line holds the entry while its last write was for the followed row,
  // and the buffer holds what the line held when that row was written.
  logic line_valid;
  kt_cp_t line_value;
  logic stored_valid;
  kt_cp_t stored_value;
  logic stored_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else if (p_write) begin
      for (int l = 0; l < StepLanes; l++) begin
        if (p_write_ok[l] && p_write_row[l][1:0] == followed_row[1:0] && p_write_col[l] == followed_col) begin
          line_valid <= p_write_row[l] == followed_row;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_write) begin
      for (int l = 0; l < StepLanes; l++) begin
        if (p_write_ok[l] && p_write_row[l] == followed_row && p_write_col[l] == followed_col) begin
          line_value <= p_write_data[l];
        end
      end
    end
  end

  assign stored_now = row_write && term_buffer == followed_buffer && row_written == followed_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_valid <= 1'b0;
    end else if (stored_now) begin
      stored_valid <= line_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stored_now) stored_value <= line_value;
  end

  // READS OF THE FOLLOWED ENTRY
  // Row r holds the entry at column c, and row c holds it at column r. A read
  // in the cycle the followed row is written is left out.
  logic pass_check;
  logic out_check;
  logic [KtLayerW-1:0] pass_entry;
  logic [KtLayerW-1:0] out_entry;
  kt_cp_t expected;

  always_ff @(posedge clk) begin
    pass_check <= rst_n && pass_read && pass_buffer == followed_buffer && stored_valid && !stored_now
        && (pass_row == followed_row || pass_row == followed_col);
    out_check <= rst_n && out_read && out_buffer == followed_buffer && stored_valid && !stored_now
        && (out_row == followed_row || out_row == followed_col);
    pass_entry <= pass_row == followed_row ? followed_col : followed_row;
    out_entry <= out_row == followed_row ? followed_col : followed_row;
    expected <= stored_value;
  end

  // An entry is compared at the ends of its two parts. Its bits are all
  // equal when written, and the other bits are left out so that synthesis
  // can drop them from the banks.
  function automatic logic [3:0] ends_of(kt_cp_t entry);
    return {entry.q[PW-1], entry.q[0], entry.i[PW-1], entry.i[0]};
  endfunction

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_p_rows_written : assert (p_rows_written == written);
      a_pass_read_back : assert (!pass_check || ends_of(pass_raw[pass_entry]) == ends_of(expected));
      a_out_read_back : assert (!out_check || ends_of(out_raw[out_entry]) == ends_of(expected));
    end
  end

endmodule
