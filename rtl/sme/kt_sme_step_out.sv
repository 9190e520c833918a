// Step result records and the response rows, read from the P buffers in request order.
module kt_sme_step_out
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           kt_mat_if.src                        rsp,

    // compute start
    input  logic                                start,
    input  logic                                start_buf,
    input  kt_step_slot_t                       start_info,
    input  logic                                comp_buf,
    output logic           [               1:0] buf_busy,
    output logic signed    [          ExpW-1:0] comp_exp,           // we of the last finished term

    // events
    input  logic                                range_event,        // R' left its range
    input  logic                                range_event_buffer,
    input  logic                                term_event,
    input  logic                                term_event_buffer,
    input  logic                                term_event_final,
    input  logic           [     StepBitsW-1:0] term_event_bits,
    input  logic                                term_event_nonzero,
    input  logic                                norm_buffer,
    output logic           [      KtTermsW-1:0] test_terms,
    output logic           [              15:0] test_tau,
    input  logic                                test_valid,
    input  logic                                test_buffer,
    input  logic                                test_pass,
    input  logic           [    KtStepErrW-1:0] test_error,

    // rows of P, a cycle after the address
    output logic                                out_buf,
    output logic           [    StepCountW-1:0] out_row,
    output logic                                out_ready,
    input  kt_cp_t                              out_raw            [KtMaxLayers]
);

  localparam int Buffers = 2;
  localparam int CountW = StepCountW;
  localparam int BitsW = StepBitsW;

  // BUFFER RECORDS
  kt_step_slot_t buf_info[Buffers];
  logic signed [ExpW-1:0] buf_exp[Buffers];  // we of the last finished term
  logic [Buffers-1:0] buf_fail;  // R' range, an empty or sunken term
  logic [Buffers-1:0] buf_tested;
  logic [Buffers-1:0] buf_pass;
  logic [KtStepErrW-1:0] buf_error[Buffers];
  logic [Buffers-1:0] buf_done;  // every entry of the last term in P
  logic [BitsW-1:0] buf_bits[Buffers];  // L of the last term
  logic [Buffers-1:0] buf_nonzero;  // P of the last term is not all zero
  logic free_event;
  logic signed [ExpW-1:0] term_exp;  // we of the term just ended
  logic low_exp;

  assign comp_exp = buf_exp[comp_buf];
  assign test_terms = buf_info[norm_buffer].terms;
  assign test_tau = buf_info[norm_buffer].tau;
  assign term_exp = buf_exp[term_event_buffer] + ExpW'(term_event_bits) - ExpW'(34);
  assign low_exp = term_exp < buf_info[term_event_buffer].ze - ExpW'(ZeroBelow);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_busy <= '0;
      buf_fail <= '0;
      buf_tested <= '0;
      buf_pass <= '0;
      buf_done <= '0;
    end else begin
      if (start) begin
        buf_busy[start_buf] <= 1'b1;
        buf_fail[start_buf] <= 1'b0;
        buf_tested[start_buf] <= 1'b0;
        buf_done[start_buf] <= 1'b0;
      end
      if (range_event) begin
        buf_fail[range_event_buffer] <= 1'b1;
      end
      if (test_valid) begin
        buf_tested[test_buffer] <= 1'b1;
        buf_pass[test_buffer] <= test_pass;
      end
      if (term_event && term_event_final) begin
        buf_done[term_event_buffer] <= 1'b1;
      end
      if (term_event && !term_event_final && (!term_event_nonzero || low_exp)) begin
        buf_fail[term_event_buffer] <= 1'b1;
      end
      if (free_event) begin
        buf_busy[out_buf] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      buf_info[start_buf] <= start_info;
      buf_exp[start_buf] <= start_info.ze;
    end
    if (term_event && !term_event_final) begin
      buf_exp[term_event_buffer] <= term_exp;
    end
    if (term_event && term_event_final) begin
      buf_bits[term_event_buffer] <= term_event_bits;
      buf_nonzero[term_event_buffer] <= term_event_nonzero;
    end
    if (test_valid) begin
      buf_error[test_buffer] <= test_error;
    end
  end

  // OUTPUT
  // Rows leave in order from the older buffer once its last term and its
  // test are in. A failed step sends one row with pass low.
  logic out_pass;
  logic signed [ExpW-1:0] out_exp;
  kt_step_slot_t out_info;

  assign out_info = buf_info[out_buf];
  assign out_ready = buf_busy[out_buf] && buf_done[out_buf] && buf_tested[out_buf];
  assign out_exp = buf_exp[out_buf] + ExpW'(buf_bits[out_buf]) - ExpW'(34);
  assign out_pass = buf_pass[out_buf] && !buf_fail[out_buf] && buf_nonzero[out_buf]
      && out_exp >= out_info.ze - ExpW'(ZeroBelow)
      && out_exp >= -ExpW'(128) && out_exp <= ExpW'(127);
  assign free_event = out_ready && (!out_pass || out_row + 1'b1 == CountW'(out_info.layers));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_buf <= 1'b0;
      out_row <= '0;
    end else if (free_event) begin
      out_buf <= !out_buf;
      out_row <= '0;
    end else if (out_ready) begin
      out_row <= out_row + 1'b1;
    end
  end

  // read stage
  logic read_valid;
  logic read_pass;
  logic read_last;
  logic [KtLayerW-1:0] read_row;
  logic [BitsW-1:0] read_bits;
  kt_step_rsp_t read_info;
  logic [5:0] read_slot;
  logic [4:0] read_layers;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= out_ready;
    end
  end

  always_ff @(posedge clk) begin
    read_pass <= out_pass;
    read_last <= free_event;
    read_row <= out_row[KtLayerW-1:0];
    read_bits <= buf_bits[out_buf];
    read_slot <= out_info.slot;
    read_layers <= out_info.layers;
    read_info.tag <= out_info.tag;
    read_info.sc <= out_info.sc;
    read_info.pass <= out_pass;
    read_info.inv_exp <= out_pass ? KtShiftW'(out_exp) : '0;
    read_info.step_err <= out_pass ? buf_error[out_buf] : '0;
  end

  // rounding stage
  logic part_valid;
  logic part_last;
  logic [KtLayerW-1:0] part_row;
  kt_step_rsp_t part_info;
  logic [5:0] part_slot;
  kt_part_row_t part_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
    end else begin
      part_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    part_info <= read_info;
    part_slot <= read_slot;
    part_row <= read_row;
    part_last <= read_last;
    part_data <= read_pass ? round_row(out_raw, read_row, read_bits, read_layers, 1'b0) : '0;
  end

  // increment stage, onto the link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp.valid <= 1'b0;
    end else begin
      rsp.valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    rsp.info <= part_info;
    rsp.slot <= part_slot;
    rsp.is_mf <= 1'b0;
    rsp.row <= part_row;
    rsp.last <= part_last;
    rsp.data <= sum_row(part_data);
  end

  // fields of the shared records that some stages do not need
  logic unused_bits;
  assign unused_bits = ^{rsp.ready, out_info, buf_error[comp_buf]};

endmodule
