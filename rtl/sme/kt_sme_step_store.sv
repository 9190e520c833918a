// Step matrices of compute: R', W and the two buffers of P.
module kt_sme_step_store
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic                                        clk,
    input  logic                                        rst_n,

    input  logic                                        start,

    // R' entries
    input  logic                                        r_write,
    input  logic     [   StepLanes-1:0]                 r_write_ok,
    input  logic     [   StepLanes-1:0]                 r_write_end,  // last entry of its row
    input  logic     [   StepLanes-1:0][KtLayerW-1:0]   r_write_row,
    input  logic     [   StepLanes-1:0][KtLayerW-1:0]   r_write_col,
    input  kt_cm18_t                                    r_write_data[StepLanes],
    output logic     [  StepCountW-1:0]                 rows_done,    // rows of R' readable now

    // P entries
    input  logic                                        p_write,
    input  logic     [   StepLanes-1:0]                 p_write_ok,
    input  logic                                        p_write_buffer,
    input  logic     [   StepLanes-1:0][KtLayerW-1:0]   p_write_row,
    input  logic     [   StepLanes-1:0][KtLayerW-1:0]   p_write_col,
    input  logic     [   StepLanes-1:0]                 p_write_end,
    input  logic                                        p_write_first,  // first group of a term
    input  kt_cp_t                                      p_write_data[StepLanes],
    output logic     [  StepCountW-1:0]                 p_rows_written,

    // rows of conj(W), which are the columns of W
    input  logic                                        w_write,
    input  logic     [    KtLayerW-1:0]                 w_write_row,
    input  kt_row_t                                     w_write_data,

    // operands, a cycle after the read: rows of R' and columns of W
    input  logic                                        r_read,
    input  logic                                        w_read,
    input  logic                                        read_split,
    input  logic     [   StepLanes-1:0]                 read_ok,
    input  logic     [   StepLanes-1:0][KtLayerW-1:0]   read_row,
    input  logic     [   StepLanes-1:0][KtLayerW-1:0]   read_col,
    output kt_row_t                                     r_rows     [StepLanes],
    output kt_row_t                                     w_columns  [StepLanes],

    // Hermitian rows of P, a cycle after the address
    input  logic                                        pass_read,
    input  logic                                        pass_buffer,
    input  logic     [    KtLayerW-1:0]                 pass_row,
    output kt_cp_t                                      pass_raw   [KtMaxLayers],
    input  logic                                        out_read,
    input  logic                                        out_buffer,
    input  logic     [    KtLayerW-1:0]                 out_row,
    output kt_cp_t                                      out_raw    [KtMaxLayers]
);

  localparam int Layers = KtMaxLayers;
  localparam int Lanes = StepLanes;
  localparam int Buffers = 2;

  // R' ROWS
  // Entries of T arrive in groups, so each row of R' is gathered in a line
  // register and written with its last entry, which is merged in on the
  // way. A group touches at most four consecutive rows, one per line.
  localparam int Lines = 4;

  kt_row_t line[Lines];
  logic [Lines-1:0] line_full;
  logic [Lines-1:0][KtLayerW-1:0] line_row;
  kt_row_t line_data[Lines];

  always_ff @(posedge clk) begin
    if (r_write) begin
      for (int l = 0; l < Lanes; l++) begin
        if (r_write_ok[l]) begin
          line[r_write_row[l][1:0]][r_write_col[l]] <= r_write_data[l];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < Lines; q++) begin
      line_full[q] = 1'b0;
      line_row[q] = '0;
      line_data[q] = line[q];
      for (int l = 0; l < Lanes; l++) begin
        if (r_write && r_write_ok[l] && r_write_row[l][1:0] == 2'(q)) begin
          line_data[q][r_write_col[l]] = r_write_data[l];
          if (r_write_end[l]) begin
            line_full[q] = 1'b1;
            line_row[q] = r_write_row[l];
          end
        end
      end
    end
  end

  // Rows finish in order, so the count follows the highest row written. A
  // row written in this cycle counts already, because the banks pass it on
  // to a read of the same cycle.
  logic [StepCountW-1:0] rows_written;

  always_comb begin
    rows_done = rows_written;
    for (int q = 0; q < Lines; q++) begin
      if (line_full[q] && StepCountW'(line_row[q]) + 1'b1 > rows_done) begin
        rows_done = StepCountW'(line_row[q]) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_written <= '0;
    end else if (start) begin
      rows_written <= '0;
    end else begin
      rows_written <= rows_done;
    end
  end

  kt_sme_step_bank #(
      .SETS         (1),
      .WRITES       (Lines),
      .BYPASS       (1'b1),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_r_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (line_full),
      .write_set (1'b0),
      .write_row (line_row),
      .write_data(line_data),
      .read      (r_read),
      .read_set  (1'b0),
      .read_split(read_split),
      .read_ok   (read_ok),
      .read_row  (read_row),
      .read_data (r_rows)
  );

  // W COLUMNS
  logic [0:0][KtLayerW-1:0] w_row;
  kt_row_t w_data[1];

  assign w_row[0] = w_write_row;
  assign w_data[0] = w_write_data;

  kt_sme_step_bank #(
      .SETS         (1),
      .WRITES       (1),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_w_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (w_write),
      .write_set (1'b0),
      .write_row (w_row),
      .write_data(w_data),
      .read      (w_read),
      .read_set  (1'b0),
      .read_split(read_split),
      .read_ok   (read_ok),
      .read_row  (read_col),
      .read_data (w_columns)
  );

  // P ROWS
  // Entries of P gather in line registers as R' does. A group can finish
  // several short rows at once, while the skewed banks take one row per
  // cycle, so finished rows are written in order from a count of rows
  // finished and a count of rows written. A line is reused four rows on, at
  // the earliest in the cycle its row is written.
  typedef kt_cp_t [Layers-1:0] p_line_t;

  p_line_t p_line[Lines];
  logic [StepCountW-1:0] p_rows_finished;
  logic p_term_buffer;
  logic p_write_now;
  logic [KtLayerW-1:0] p_write_index;

  always_ff @(posedge clk) begin
    if (p_write) begin
      for (int l = 0; l < Lanes; l++) begin
        if (p_write_ok[l]) begin
          p_line[p_write_row[l][1:0]][p_write_col[l]] <= p_write_data[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_rows_finished <= '0;
      p_rows_written <= '0;
    end else begin
      if (p_write && p_write_first) begin
        p_rows_finished <= '0;
        p_rows_written <= '0;
      end else if (p_write_now) begin
        p_rows_written <= p_rows_written + 1'b1;
      end
      if (p_write) begin
        for (int l = 0; l < Lanes; l++) begin
          if (p_write_ok[l] && p_write_end[l]) begin
            p_rows_finished <= StepCountW'(p_write_row[l]) + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p_write && p_write_first) begin
      p_term_buffer <= p_write_buffer;
    end
  end

  assign p_write_now = p_rows_written < p_rows_finished;
  assign p_write_index = p_rows_written[KtLayerW-1:0];

  // P BUFFERS
  // P has two buffers, so that the rows of one request leave while the
  // next one is computed. The copy into W reads the buffer in compute and
  // the output the older one, so each buffer serves one of them at a time.
  localparam int EntryW = $bits(kt_cp_t);

  p_line_t p_data[Buffers];
  logic [Buffers-1:0] p_read;
  logic [KtLayerW-1:0] p_read_row[Buffers];
  logic pass_data_buffer;
  logic out_data_buffer;

  for (genvar b = 0; b < Buffers; b++) begin : g_p
    assign p_read[b] = (pass_read && pass_buffer == 1'(b)) || (out_read && out_buffer == 1'(b));
    assign p_read_row[b] = (pass_read && pass_buffer == 1'(b)) ? pass_row : out_row;

    kt_sme_step_herm #(
        .ENTRY_WIDTH  (EntryW),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_p (
        .clk       (clk),
        .write     (p_write_now && p_term_buffer == 1'(b)),
        .write_row (p_write_index),
        .write_data(p_line[p_write_index[1:0]]),
        .read      (p_read[b]),
        .read_row  (p_read_row[b]),
        .read_data (p_data[b])
    );
  end

  always_ff @(posedge clk) begin
    if (pass_read) begin
      pass_data_buffer <= pass_buffer;
    end
    if (out_read) begin
      out_data_buffer <= out_buffer;
    end
  end

  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      pass_raw[j] = p_data[pass_data_buffer][j];
      out_raw[j] = p_data[out_data_buffer][j];
    end
  end

endmodule
