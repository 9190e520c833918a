// Assertions for the P rows of kt_sme_step_store, attached by bind.
module kt_sme_step_store_chk
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  p_write,
    input logic   [StepLanes-1:0]                p_write_ok,
    input logic                                  p_write_buffer,
    input logic   [StepLanes-1:0][KtLayerW-1:0]  p_write_row,
    input logic   [StepLanes-1:0][KtLayerW-1:0]  p_write_col,
    input logic   [StepLanes-1:0]                p_write_end,
    input logic                                  p_write_first,
    input kt_cp_t                                p_write_data  [StepLanes],
    input logic   [ StepCountW-1:0]              p_rows_written,
    input logic                                  pass_read,
    input logic                                  pass_buffer,
    input logic   [   KtLayerW-1:0]              pass_row,
    input kt_cp_t                                pass_raw      [KtMaxLayers],
    input logic                                  out_read,
    input logic                                  out_buffer,
    input logic   [   KtLayerW-1:0]              out_row,
    input kt_cp_t                                out_raw       [KtMaxLayers]
);

  localparam int Layers = KtMaxLayers;
  localparam int Lines = 4;
  localparam int Buffers = 2;

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // ROWS OF A TERM
  // Rows finish in order, the highest row ended so far counting, and reach
  // the banks one per cycle after they finish.
  logic [StepCountW-1:0] finished;
  logic [StepCountW-1:0] written;
  logic term_open;
  logic term_buffer;
  logic row_write;
  logic [KtLayerW-1:0] row_written;
  logic end_seen;
  logic [StepCountW-1:0] end_next;
  logic ends_in_order;
  logic entries_open;

  assign row_write = written < finished;
  assign row_written = written[KtLayerW-1:0];

  always_comb begin
    end_seen = 1'b0;
    end_next = '0;
    ends_in_order = 1'b1;
    entries_open = 1'b1;
    for (int l = 0; l < StepLanes; l++) begin
      if (p_write_ok[l] && p_write_end[l]) begin
        if (end_seen && StepCountW'(p_write_row[l]) < end_next) ends_in_order = 1'b0;
        end_seen = 1'b1;
        end_next = StepCountW'(p_write_row[l]) + 1'b1;
      end
      if (p_write_ok[l] && (p_write_first ? p_write_row[l] >= KtLayerW'(Lines)
                                          : StepCountW'(p_write_row[l]) < finished)) begin
        entries_open = 1'b0;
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
      if (p_write && end_seen) begin
        finished <= end_next;
      end else if (p_write && p_write_first) begin
        finished <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_write && p_write_first) begin
      term_buffer <= p_write_buffer;
    end
  end

  a_p_rows_written :
  assert property (p_rows_written == written);

  a_p_term_opened :
  assert property (p_write |-> p_write_first || term_open);

  a_p_ends_in_order :
  assert property (p_write |-> ends_in_order);

  a_p_row_open :
  assert property (p_write |-> entries_open);

  a_p_one_port_per_buffer :
  assert property (!(pass_read && out_read && pass_buffer == out_buffer));

  // LINES AND BUFFERS
  // Each entry of a line remembers the row it was last written for, and a
  // buffer entry is known once its row was written with its own entry in the
  // line. The banks hold the upper triangle only.
  kt_cp_t line_value[Lines][Layers];
  logic [KtLayerW-1:0] line_row[Lines][Layers];
  logic [Lines-1:0][Layers-1:0] line_known;
  kt_cp_t stored[Buffers][Layers][Layers];
  logic [Buffers-1:0][Layers-1:0][Layers-1:0] stored_known;
  logic [1:0] written_line;

  assign written_line = row_written[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_known <= '0;
      stored_known <= '0;
    end else begin
      if (row_write) begin
        for (int j = 0; j < Layers; j++) begin
          if (j >= int'(row_written)) begin
            stored_known[term_buffer][row_written][j] <= line_known[written_line][j]
                && line_row[written_line][j] == row_written;
          end
        end
      end
      if (p_write) begin
        for (int l = 0; l < StepLanes; l++) begin
          if (p_write_ok[l]) line_known[p_write_row[l][1:0]][p_write_col[l]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_write) begin
      for (int j = 0; j < Layers; j++) begin
        if (j >= int'(row_written)) stored[term_buffer][row_written][j] <= line_value[written_line][j];
      end
    end
    if (p_write) begin
      for (int l = 0; l < StepLanes; l++) begin
        if (p_write_ok[l]) begin
          line_value[p_write_row[l][1:0]][p_write_col[l]] <= p_write_data[l];
          line_row[p_write_row[l][1:0]][p_write_col[l]] <= p_write_row[l];
        end
      end
    end
  end

  // READ BACK
  // Entry j of row r is (r, j) on and above the diagonal and (j, r) below
  // it. An entry whose row is written in the cycle of the read is left out.
  kt_cp_t [Layers-1:0] pass_expected;
  kt_cp_t [Layers-1:0] out_expected;
  logic [Layers-1:0] pass_known;
  logic [Layers-1:0] out_known;

  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      logic [KtLayerW-1:0] pass_at;
      logic [KtLayerW-1:0] pass_entry;
      logic [KtLayerW-1:0] out_at;
      logic [KtLayerW-1:0] out_entry;
      pass_at = KtLayerW'(j) >= pass_row ? pass_row : KtLayerW'(j);
      pass_entry = KtLayerW'(j) >= pass_row ? KtLayerW'(j) : pass_row;
      out_at = KtLayerW'(j) >= out_row ? out_row : KtLayerW'(j);
      out_entry = KtLayerW'(j) >= out_row ? KtLayerW'(j) : out_row;
      pass_expected[j] = stored[pass_buffer][pass_at][pass_entry];
      out_expected[j] = stored[out_buffer][out_at][out_entry];
      pass_known[j] = stored_known[pass_buffer][pass_at][pass_entry]
          && !(row_write && term_buffer == pass_buffer && row_written == pass_at);
      out_known[j] = stored_known[out_buffer][out_at][out_entry]
          && !(row_write && term_buffer == out_buffer && row_written == out_at);
    end
  end

  for (genvar j = 0; j < Layers; j++) begin : g_entry
    a_pass_read_back :
    assert property (pass_read && pass_known[j] |=> pass_raw[j] == $past(pass_expected[j]));

    a_out_read_back :
    assert property (out_read && out_known[j] |=> out_raw[j] == $past(out_expected[j]));
  end

endmodule
