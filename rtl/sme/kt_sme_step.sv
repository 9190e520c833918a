// Step engine: residual, weighted norm and test, Neumann terms and the new inverse.
module kt_sme_step
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          kt_ctx_if.user ctx,
          kt_step_if.dst req,
          kt_mat_if.src  rsp,

    // shared product array
    output logic                            mac_want,
    input  logic                            mac_grant,
    output kt_row_t        [ArrayLanes-1:0] mac_a,
    output kt_row_t        [ArrayLanes-1:0] mac_b,
    output logic                            mac_split,
    input  kt_cdot_t       [ArrayLanes-1:0] mac_sum,
    input  kt_cdot_t       [ArrayLanes-1:0] mac_high
);

  localparam int Layers = KtMaxLayers;
  localparam int Lanes = StepLanes;
  localparam int CountW = StepCountW;
  localparam int WeightW = StepWeightW;  // h, signed
  localparam int BitsW = StepBitsW;
  localparam int ZShiftMax = 37;  // left shift of Z in P, see ZeroBelow


  // LOAD STAGE
  logic [1:0] slot_full;
  kt_step_slot_t slot_info[2];
  logic release_valid;
  logic release_slot;
  logic a_read;
  logic z_read;
  logic r_read;
  logic w_read;
  logic read_slot;
  logic read_split;
  kt_row_t a_rows[Lanes];
  kt_row_t z_columns[Lanes];
  logic [Lanes-1:0][KtLayerW-1:0] z_read_row;
  kt_step_group_t read_group;
  logic early;

  kt_sme_step_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .req          (req),
      .slot_full    (slot_full),
      .slot_info    (slot_info),
      .a_read       (a_read),
      .z_read       (z_read),
      .read_slot    (read_slot),
      .read_split   (read_split),
      .read_ok      (read_group.ok),
      .a_read_row   (read_group.col),
      .z_read_row   (z_read_row),
      .a_rows       (a_rows),
      .z_columns    (z_columns),
      .release_valid(release_valid),
      .release_slot (release_slot)
  );

  // SEQUENCER
  kt_step_seq_e seq_state;
  logic read;
  logic comp_slot;
  logic comp_buf;
  logic [KtTermsW-1:0] term;
  logic [CountW-1:0] rows_done;  // complete rows of R'
  logic [CountW-1:0] pass_row;
  logic pass_start;
  logic pass_read;
  logic [4:0] comp_layers;
  logic [KtTermsW-1:0] comp_terms;
  logic start;
  logic start_slot;
  logic start_buf;
  logic issue;
  logic [1:0] buf_busy;
  logic term_event;
  logic term_event_buffer;

  kt_sme_step_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_full        (slot_full),
      .slot_info        (slot_info),
      .buf_busy         (buf_busy),
      .rows_done        (rows_done),
      .term_event       (term_event),
      .term_event_buffer(term_event_buffer),
      .mac_grant        (mac_grant),
      .mac_want         (mac_want),
      .issue            (issue),
      .read             (read),
      .start            (start),
      .start_slot       (start_slot),
      .start_buf        (start_buf),
      .state            (seq_state),
      .comp_slot        (comp_slot),
      .comp_buf         (comp_buf),
      .comp_layers      (comp_layers),
      .comp_terms       (comp_terms),
      .term             (term),
      .early            (early),
      .read_group       (read_group),
      .release_valid    (release_valid),
      .release_slot     (release_slot),
      .pass_start       (pass_start),
      .pass_read        (pass_read),
      .pass_row         (pass_row)
  );

  // STORAGE
  logic r_write;
  logic p_write;
  kt_cp_t p_write_data[Lanes];
  logic w_write;
  logic [KtLayerW-1:0] w_write_row;
  kt_row_t w_write_data;
  kt_row_t r_rows[Lanes];
  kt_row_t w_columns[Lanes];
  kt_cp_t pass_raw[Layers];
  logic out_buf;
  logic [CountW-1:0] out_row;
  kt_cp_t out_raw[Layers];
  logic [CountW-1:0] p_rows_written;  // rows of P readable
  logic out_ready;
  kt_cm18_t ident[Lanes];
  kt_step_meta_t meta1;
  logic valid1;

  kt_sme_step_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .r_write       (r_write),
      .r_write_ok    (meta1.ok),
      .r_write_end   (meta1.row_end),
      .r_write_row   (meta1.row),
      .r_write_col   (meta1.col),
      .r_write_data  (ident),
      .rows_done     (rows_done),
      .p_write       (p_write),
      .p_write_ok    (meta1.ok),
      .p_write_buffer(meta1.buffer),
      .p_write_row   (meta1.row),
      .p_write_col   (meta1.col),
      .p_write_end   (meta1.row_end),
      .p_write_first (meta1.first),
      .p_write_data  (p_write_data),
      .p_rows_written(p_rows_written),
      .w_write       (w_write),
      .w_write_row   (w_write_row),
      .w_write_data  (w_write_data),
      .r_read        (r_read),
      .w_read        (w_read),
      .read_split    (read_split),
      .read_ok       (read_group.ok),
      .read_row      (read_group.row),
      .read_col      (read_group.col),
      .r_rows        (r_rows),
      .w_columns     (w_columns),
      .pass_read     (pass_read),
      .pass_buffer   (comp_buf),
      .pass_row      (pass_row[KtLayerW-1:0]),
      .pass_raw      (pass_raw),
      .out_read      (out_ready),
      .out_buffer    (out_buf),
      .out_row       (out_row[KtLayerW-1:0]),
      .out_raw       (out_raw)
  );

  // RECORDS AND OUTPUT
  logic signed [ExpW-1:0] comp_exp;  // we of the last finished term
  logic term_event_final;
  logic [BitsW-1:0] term_event_bits;
  logic term_event_nonzero;  // some component of P is not zero
  logic range_event;
  logic range_event_buffer;
  logic norm_buffer;
  logic [KtTermsW-1:0] test_terms;
  logic [15:0] test_tau;
  logic test_valid;
  logic test_buffer;
  logic test_pass;
  logic [KtStepErrW-1:0] test_error;

  kt_sme_step_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .rsp               (rsp),
      .start             (start),
      .start_buf         (start_buf),
      .start_info        (slot_info[start_slot]),
      .comp_buf          (comp_buf),
      .buf_busy          (buf_busy),
      .comp_exp          (comp_exp),
      .range_event       (range_event),
      .range_event_buffer(range_event_buffer),
      .term_event        (term_event),
      .term_event_buffer (term_event_buffer),
      .term_event_final  (term_event_final),
      .term_event_bits   (term_event_bits),
      .term_event_nonzero(term_event_nonzero),
      .norm_buffer       (norm_buffer),
      .test_terms        (test_terms),
      .test_tau          (test_tau),
      .test_valid        (test_valid),
      .test_buffer       (test_buffer),
      .test_pass         (test_pass),
      .test_error        (test_error),
      .out_buf           (out_buf),
      .out_row           (out_row),
      .out_ready         (out_ready),
      .out_raw           (out_raw)
  );

  // OPERAND READS
  // Z is held as the rows of conj(Z), which are its columns, and W the same
  // way. The residual therefore forms conj(Z_i) . A_j from a row of conj(Z)
  // and a row of A', and takes the conjugate of the sum. Sources are read
  // with the group in the sequencer's registers, or with the first group of
  // a request as it starts, and the data wait in the RAM outputs until the
  // array takes the group.
  logic comp_residual;
  logic read_residual;
  logic signed [ExpW-1:0] term_shift;
  kt_step_slot_t comp_slot_info;
  logic [4:0] read_layers;

  assign comp_slot_info = slot_info[comp_slot];
  assign comp_residual = seq_state == SeqResidual;
  assign read_slot = comp_slot;
  assign read_layers = early ? comp_slot_info.layers : comp_layers;
  assign read_residual = early || comp_residual;
  assign read_split = read_layers <= 5'(SplitLayers);
  assign a_read = read && read_residual;
  assign z_read = read;
  assign r_read = read && !read_residual;
  assign w_read = read && !read_residual && term != KtTermsW'(1);

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      z_read_row[l] = read_residual ? read_group.row[l] : read_group.col[l];
    end
  end

  // we - ze - 17, clamped where P would leave its width
  always_comb begin
    term_shift = comp_exp - comp_slot_info.ze - ExpW'(17);
    if (term_shift < -ExpW'(ZShiftMax)) begin
      term_shift = -ExpW'(ZShiftMax);
    end
  end

  // STAGED GROUP
  kt_step_meta_t staged;
  logic staged_first_term;

  always_ff @(posedge clk) begin
    if (read) begin
      staged.ok <= read_group.ok;
      staged.row_end <= read_group.row_end;
      staged.row <= read_group.row;
      staged.col <= read_group.col;
      staged.residual <= read_residual;
      staged.buffer <= comp_buf;
      staged.first <= read_group.first;
      staged.last <= read_group.last;
      staged.final_term <= !early && term == comp_terms;
      staged.layers <= read_layers;
      staged.shift <= read_residual ? -comp_slot_info.ze : term_shift;
      staged.z_value <= '0;
      for (int l = 0; l < Lanes; l++) begin
        staged.weight[l] <= 2 * (WeightW'(comp_slot_info.layer_exp[read_group.col[l]])
            - WeightW'(comp_slot_info.layer_exp[read_group.row[l]])) - WeightW'(2);
      end
      staged_first_term <= early || term == KtTermsW'(1);
    end
  end

  // OPERANDS
  // Entries at and above U are zero on both sides of every dot product,
  // so rows left from an earlier request never count. The array registers
  // the operands. Up to U = 8 every array lane takes two entries, one in
  // each half of its terms.
  kt_step_meta_t meta[DotLatency+1];
  logic meta_valid[DotLatency+1];
  logic [Layers-1:0] layer_mask;
  kt_row_t entry_a[Lanes];
  kt_row_t entry_b[Lanes];
  logic staged_split;

  assign staged_split = staged.layers <= 5'(SplitLayers);

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      layer_mask[k] = k < int'(staged.layers);
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < Layers; k++) begin
        kt_cm18_t a_value;
        kt_cm18_t b_value;
        if (staged.residual) begin
          a_value = z_columns[l][k];
          b_value = a_rows[l][k];
        end else begin
          a_value = r_rows[l][k];
          b_value = staged_first_term ? z_columns[l][k] : w_columns[l][k];
        end
        entry_a[l][k] = layer_mask[k] ? a_value : '0;
        entry_b[l][k] = layer_mask[k] ? b_value : '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < ArrayLanes; p++) begin
      if (staged_split) begin
        mac_a[p] = {entry_a[2*p+1][SplitLayers-1:0], entry_a[2*p][SplitLayers-1:0]};
        mac_b[p] = {entry_b[2*p+1][SplitLayers-1:0], entry_b[2*p][SplitLayers-1:0]};
      end else begin
        mac_a[p] = entry_a[p];
        mac_b[p] = entry_b[p];
      end
    end
  end

  assign mac_split = staged_split;

  // Z_ij is entry i of column j.
  always_ff @(posedge clk) begin
    meta[0] <= staged;
    for (int l = 0; l < Lanes; l++) begin
      meta[0].z_value[l] <= z_columns[l][staged.row[l]];
    end
    for (int s = 1; s <= DotLatency; s++) begin
      meta[s] <= meta[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s <= DotLatency; s++) begin
        meta_valid[s] <= 1'b0;
      end
    end else begin
      meta_valid[0] <= issue;
      for (int s = 1; s <= DotLatency; s++) begin
        meta_valid[s] <= meta_valid[s-1];
      end
    end
  end

  // DOT PRODUCT TAIL
  kt_step_meta_t meta2;
  logic valid2;
  kt_cm18_t residual2[Lanes];

  kt_sme_step_tail u_tail (
      .clk               (clk),
      .rst_n             (rst_n),
      .meta_early        (meta[DotLatency-1]),
      .meta_in           (meta[DotLatency]),
      .valid_in          (meta_valid[DotLatency]),
      .mac_sum           (mac_sum),
      .mac_high          (mac_high),
      .meta1             (meta1),
      .valid1            (valid1),
      .ident             (ident),
      .range_event       (range_event),
      .p_data            (p_write_data),
      .meta2             (meta2),
      .valid2            (valid2),
      .residual2         (residual2),
      .term_event        (term_event),
      .term_event_buffer (term_event_buffer),
      .term_event_final  (term_event_final),
      .term_event_bits   (term_event_bits),
      .term_event_nonzero(term_event_nonzero)
  );

  assign range_event_buffer = meta1.buffer;
  assign r_write = valid1 && meta1.residual;
  assign p_write = valid1 && !meta1.residual;

  // WEIGHTED NORM AND TEST
  logic norm_valid;
  logic [NormW-1:0] norm;
  logic [Lanes-1:0][WeightW-1:0] weight2;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      weight2[l] = meta2.weight[l];
    end
  end

  kt_sme_step_norm u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid2 && meta2.residual),
      .in_ok     (meta2.ok),
      .in_weight (weight2),
      .in_value  (residual2),
      .in_buffer (meta2.buffer),
      .in_first  (meta2.first),
      .in_last   (meta2.last),
      .out_valid (norm_valid),
      .out_buffer(norm_buffer),
      .out_norm  (norm)
  );

  kt_sme_step_test u_test (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (norm_valid),
      .in_buffer (norm_buffer),
      .in_norm   (norm),
      .in_terms  (test_terms),
      .in_tau    (test_tau),
      .out_valid (test_valid),
      .out_buffer(test_buffer),
      .out_pass  (test_pass),
      .out_error (test_error)
  );

  // W PASS
  // The last row lands in W two cycles after it is read, a cycle ahead of
  // the first read of the next term.
  logic pass_valid;
  logic pass_part_valid;
  logic [KtLayerW-1:0] pass_index;
  logic [KtLayerW-1:0] pass_part_index;
  logic [BitsW-1:0] pass_bits;
  logic [BitsW-1:0] pass_shift_bits;
  kt_part_row_t pass_part;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
      pass_part_valid <= 1'b0;
    end else begin
      pass_valid <= pass_read;
      pass_part_valid <= pass_valid;
    end
  end

  always_ff @(posedge clk) begin
    pass_index <= pass_row[KtLayerW-1:0];
    pass_shift_bits <= pass_start ? term_event_bits : pass_bits;
    pass_part_index <= pass_index;
    pass_part <= round_row(pass_raw, pass_index, pass_shift_bits, comp_layers, 1'b1);
  end

  assign w_write = pass_part_valid;
  assign w_write_row = pass_part_index;
  assign w_write_data = sum_row(pass_part);

  // The exponent and the checks of a term that is not the last.
  always_ff @(posedge clk) begin
    if (pass_start) begin
      pass_bits <= term_event_bits;
    end
  end

  // fields of the shared records that some stages do not need
  logic unused_bits;
  assign unused_bits = ^{meta1, meta2, comp_slot_info, p_rows_written, pass_row[KtLayerW], out_row[KtLayerW],
                         read_group.need_row, read_group.next_row, read_group.next_col};

endmodule
