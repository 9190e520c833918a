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
  localparam int Buffers = 2;
  localparam int CountW = KtLayerW + 1;
  localparam int WeightW = 8;  // h, signed
  localparam int BitsW = 7;  // nbits of a P component
  localparam int PassLatency = 2;
  localparam int RowShiftMax = 22;  // left shift of T that saturates R' already
  localparam int ZShiftMax = 37;  // left shift of Z in P, see ZeroBelow

  typedef enum logic [2:0] {
    SeqIdle,
    SeqResidual,  // entries of T
    SeqTerm,  // upper-triangle entries of P
    SeqWaitTerm,  // L of a term that is not the last
    SeqPass,  // P rounded into W
    SeqPassWait
  } seq_state_e;

  typedef struct packed {
    logic [Lanes-1:0]                    ok;
    logic [Lanes-1:0][KtLayerW-1:0]      row;
    logic [Lanes-1:0][KtLayerW-1:0]      col;
    logic                                residual;  // else a Neumann term
    logic                                buffer;
    logic                                first;
    logic                                last;
    logic                                final_term;
    logic [4:0]                          layers;
    logic signed [ExpW-1:0]              shift;     // -ze for T, we - ze - 17 for P
    kt_cm18_t [Lanes-1:0]                z_value;   // Z_ij for P
    logic signed [Lanes-1:0][WeightW-1:0] weight;   // h for the norm
  } meta_t;

  // LOAD STAGE
  logic [1:0] slot_full;
  kt_step_slot_t slot_info[2];
  kt_row_t [1:0][Layers-1:0] a_mat;
  kt_row_t [1:0][Layers-1:0] z_mat;
  logic release_valid;
  logic release_slot;

  kt_sme_step_load u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .req          (req),
      .slot_full    (slot_full),
      .slot_info    (slot_info),
      .a_mat        (a_mat),
      .z_mat        (z_mat),
      .release_valid(release_valid),
      .release_slot (release_slot)
  );

  // STORAGE
  // R' and W serve one request at a time. P has two buffers, so that the
  // rows of one request leave while the next one is computed. Every entry
  // is read by row and by column, so these are packed flop arrays.
  kt_row_t [Layers-1:0] r_mat;
  kt_row_t [Layers-1:0] w_mat;
  kt_cp_t [Buffers-1:0][Layers-1:0][Layers-1:0] p_mat;

  // BUFFER RECORDS
  logic [Buffers-1:0] buf_busy;
  kt_step_slot_t buf_info[Buffers];
  logic signed [ExpW-1:0] buf_exp[Buffers];  // we of the last finished term
  logic [Buffers-1:0] buf_fail;  // R' range, an empty or sunken term
  logic [Buffers-1:0] buf_tested;
  logic [Buffers-1:0] buf_pass;
  logic [KtStepErrW-1:0] buf_error[Buffers];
  logic [Buffers-1:0] buf_done;  // every entry of the last term in P
  logic [BitsW-1:0] buf_bits[Buffers];  // L of the last term
  logic [Buffers-1:0] buf_nonzero;  // P of the last term is not all zero

  // SEQUENCER
  seq_state_e seq_state;
  logic comp_slot;
  logic comp_buf;
  logic [KtTermsW-1:0] term;
  logic [CountW-1:0] rows_done;  // complete rows of R'
  logic [CountW-1:0] pass_row;
  logic [1:0] pass_wait;
  logic [BitsW-1:0] pass_bits;
  logic [4:0] comp_layers;  // of the request in compute, from its start
  logic [KtTermsW-1:0] comp_terms;
  logic start;
  logic issue;
  logic group_last;
  logic [KtLayerW-1:0] lane_row[Lanes];
  logic [KtLayerW-1:0] lane_col[Lanes];
  logic [Lanes-1:0] lane_ok;
  logic [CountW-1:0] need_row;

  // events into the records
  logic term_event;
  logic term_event_buffer;
  logic term_event_final;
  logic [BitsW-1:0] term_event_bits;
  logic term_event_nonzero;  // some component of P is not zero
  logic range_event;
  logic range_event_buffer;
  logic test_valid;
  logic test_buffer;
  logic test_pass;
  logic [KtStepErrW-1:0] test_error;
  logic free_event;
  logic out_buf;

  assign start = seq_state == SeqIdle && slot_full[comp_slot] && !buf_busy[comp_buf];

  // GROUPS OF FOUR ENTRIES
  // Four entries per cycle, row by row: every (i, j) of T, or i <= j of P.
  // The group in issue is kept in registers, and the next one is planned
  // from it, so the entry indices reach the operand reads straight from
  // flops.
  typedef struct packed {
    logic [Lanes-1:0][KtLayerW-1:0] row;
    logic [Lanes-1:0][KtLayerW-1:0] col;
    logic [Lanes-1:0]               ok;
    logic [CountW-1:0]              need_row;  // row of the last entry
    logic [CountW-1:0]              next_row;  // first entry of the next group
    logic [CountW-1:0]              next_col;
    logic                           first;
    logic                           last;
  } group_t;

  function automatic group_t plan_group(logic [CountW-1:0] row, logic [CountW-1:0] col,
                                        logic [4:0] layers, logic residual);
    group_t plan;
    logic [CountW-1:0] r;
    logic [CountW-1:0] c;
    logic split;
    plan = '0;
    plan.first = row == '0 && col == '0;
    split = layers <= 5'(SplitLayers);
    r = row;
    c = col;
    for (int l = 0; l < Lanes; l++) begin
      plan.row[l] = r[KtLayerW-1:0];
      plan.col[l] = c[KtLayerW-1:0];
      plan.ok[l] = r < CountW'(layers) && (split || l < ArrayLanes);
      if (plan.ok[l]) begin
        plan.need_row = r;
        if (c + 1'b1 == CountW'(layers)) begin
          r = r + 1'b1;
          c = residual ? '0 : r;
        end else begin
          c = c + 1'b1;
        end
      end
    end
    plan.next_row = r;
    plan.next_col = c;
    plan.last = r >= CountW'(layers);
    return plan;
  endfunction

  group_t group;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_row[l] = group.row[l];
      lane_col[l] = group.col[l];
    end
  end

  assign lane_ok = group.ok;
  assign need_row = group.need_row;
  assign group_last = group.last;
  // The array serves the equalization too, so a group waits for its grant.
  assign mac_want = seq_state == SeqResidual
      || (seq_state == SeqTerm && (term != KtTermsW'(1) || need_row < rows_done));
  assign issue = mac_want && mac_grant;
  assign release_valid = seq_state == SeqTerm && issue && group_last && term == comp_terms;
  assign release_slot = comp_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_state <= SeqIdle;
      comp_slot <= 1'b0;
      comp_buf <= 1'b0;
      comp_layers <= '0;
      comp_terms <= '0;
      group <= '0;
      term <= KtTermsW'(1);
      pass_row <= '0;
      pass_wait <= '0;
    end else begin
      case (seq_state)
        SeqIdle: begin
          if (start) begin
            seq_state <= SeqResidual;
            comp_layers <= slot_info[comp_slot].layers;
            comp_terms <= slot_info[comp_slot].terms;
            group <= plan_group('0, '0, slot_info[comp_slot].layers, 1'b1);
          end
        end
        SeqResidual: begin
          if (issue) begin
            group <= plan_group(group.next_row, group.next_col, comp_layers, 1'b1);
            if (group_last) begin
              seq_state <= SeqTerm;
              group <= plan_group('0, '0, comp_layers, 1'b0);
              term <= KtTermsW'(1);
            end
          end
        end
        SeqTerm: begin
          if (issue) begin
            group <= plan_group(group.next_row, group.next_col, comp_layers, 1'b0);
            if (group_last && term == comp_terms) begin
              seq_state <= SeqIdle;
              comp_slot <= !comp_slot;
              comp_buf <= !comp_buf;
            end else if (group_last) begin
              seq_state <= SeqWaitTerm;
            end
          end
        end
        SeqWaitTerm: begin
          if (term_event && term_event_buffer == comp_buf) begin
            seq_state <= SeqPass;
            pass_row <= '0;
          end
        end
        SeqPass: begin
          pass_row <= pass_row + 1'b1;
          if (pass_row + 1'b1 == CountW'(comp_layers)) begin
            seq_state <= SeqPassWait;
            pass_wait <= '0;
          end
        end
        SeqPassWait: begin
          pass_wait <= pass_wait + 1'b1;
          if (pass_wait == 2'(PassLatency - 1)) begin
            seq_state <= SeqTerm;
            term <= term + 1'b1;
            group <= plan_group('0, '0, comp_layers, 1'b0);
          end
        end
        default: seq_state <= SeqIdle;
      endcase
    end
  end

  // OPERANDS
  // Entries at and above U are zero on both sides of every dot product,
  // so rows left from an earlier request never count. The array registers
  // the operands. Up to U = 8 every array lane takes two entries, one in
  // each half of its terms.
  meta_t meta[DotLatency+1];
  logic meta_valid[DotLatency+1];
  logic [Layers-1:0] layer_mask;
  logic signed [ExpW-1:0] term_shift;
  kt_step_slot_t comp_slot_info;
  kt_row_t entry_a[Lanes];
  kt_row_t entry_b[Lanes];
  logic comp_split;

  assign comp_slot_info = slot_info[comp_slot];
  assign comp_split = comp_layers <= 5'(SplitLayers);

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      layer_mask[k] = k < int'(comp_layers);
    end
  end

  // we - ze - 17, clamped where P would leave its width
  always_comb begin
    term_shift = buf_exp[comp_buf] - comp_slot_info.ze - ExpW'(17);
    if (term_shift < -ExpW'(ZShiftMax)) begin
      term_shift = -ExpW'(ZShiftMax);
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int k = 0; k < Layers; k++) begin
        kt_cm18_t a_value;
        kt_cm18_t b_value;
        if (seq_state == SeqResidual) begin
          a_value = z_mat[comp_slot][lane_row[l]][k];
          b_value = a_mat[comp_slot][k][lane_col[l]];
        end else begin
          a_value = r_mat[lane_row[l]][k];
          b_value = (term == KtTermsW'(1)) ? z_mat[comp_slot][k][lane_col[l]] : w_mat[k][lane_col[l]];
        end
        entry_a[l][k] = layer_mask[k] ? a_value : '0;
        entry_b[l][k] = layer_mask[k] ? b_value : '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < ArrayLanes; p++) begin
      if (comp_split) begin
        mac_a[p] = {entry_a[2*p+1][SplitLayers-1:0], entry_a[2*p][SplitLayers-1:0]};
        mac_b[p] = {entry_b[2*p+1][SplitLayers-1:0], entry_b[2*p][SplitLayers-1:0]};
      end else begin
        mac_a[p] = entry_a[p];
        mac_b[p] = entry_b[p];
      end
    end
  end

  assign mac_split = comp_split;

  always_ff @(posedge clk) begin
    meta[0].ok <= lane_ok;
    for (int l = 0; l < Lanes; l++) begin
      meta[0].row[l] <= lane_row[l];
      meta[0].col[l] <= lane_col[l];
      meta[0].z_value[l] <= z_mat[comp_slot][lane_row[l]][lane_col[l]];
      meta[0].weight[l] <= 2 * (WeightW'(comp_slot_info.layer_exp[lane_col[l]])
          - WeightW'(comp_slot_info.layer_exp[lane_row[l]])) - WeightW'(2);
    end
    meta[0].residual <= seq_state == SeqResidual;
    meta[0].buffer <= comp_buf;
    meta[0].first <= group.first;
    meta[0].last <= group_last;
    meta[0].final_term <= term == comp_terms;
    meta[0].layers <= comp_layers;
    meta[0].shift <= (seq_state == SeqResidual) ? -comp_slot_info.ze : term_shift;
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

  // DOT PRODUCTS
  kt_cdot_t dot_sum[Lanes];
  logic dot_split;

  assign dot_split = meta[DotLatency].layers <= 5'(SplitLayers);

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (dot_split) begin
        dot_sum[l] = l[0] ? mac_high[l/2] : mac_sum[l/2];
      end else begin
        dot_sum[l] = (l < ArrayLanes) ? mac_sum[l] : '0;
      end
    end
  end

  // Z TERM OF P
  // rnd(Z_ij, we - ze - 17) needs no dot product, so it is shifted beside
  // the last stage of the dot products. Its rounding bit enters the low
  // half of P as the carry in.
  typedef struct packed {
    logic signed [PW-1:0] value;
    logic                 up;
  } z_part_t;

  z_part_t z_part_i[Lanes];
  z_part_t z_part_q[Lanes];

  function automatic z_part_t shift_z(logic signed [KtMantW-1:0] value, int shift);
    z_part_t part;
    logic signed [PW-1:0] moved;
    part = '0;
    if (shift <= 0) begin
      part.value = PW'(value) <<< (-shift);
    end else if (shift <= KtMantW) begin
      moved = PW'(value) >>> (shift - 1);
      part.up = moved[0];
      part.value = moved >>> 1;
    end
    return part;
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      z_part_i[l] <= shift_z(meta[DotLatency-1].z_value[l].i, int'(meta[DotLatency-1].shift));
      z_part_q[l] <= shift_z(meta[DotLatency-1].z_value[l].q, int'(meta[DotLatency-1].shift));
    end
  end

  // STAGE 1 SHIFT OF T AND THE LOW HALF OF P
  // T is rounded by -ze, and I - T saturates to R'. The shift keeps the
  // rounding bit apart and only the low bits of a value that can still
  // land inside the range, so the next stage adds no more than 21 bits.
  // P = rnd(Z_ij) + the dot product is added in two halves over two
  // stages, the carry between them registered.
  localparam int LowPW = PW / 2;
  localparam int HighPW = PW - LowPW;
  localparam int TW = KtMantW + 1;
  localparam int IdentW = TW + 2;

  typedef struct packed {
    logic                 above;  // at or past 2^18
    logic                 below;  // below -2^18
    logic                 up;
    logic signed [TW-1:0] value;
  } t_part_t;

  typedef struct packed {
    logic [LowPW:0]           low;  // with the carry out
    logic signed [HighPW-1:0] z_high;
    logic signed [HighPW-1:0] dot_high;
  } p_half_t;

  function automatic t_part_t shift_t(wide_t value, int shift);
    t_part_t part;
    wide_t moved;
    part = '0;
    moved = '0;
    if (shift <= 0) begin
      moved = value <<< (-shift);
    end else if (shift < WideW) begin
      moved = value >>> (shift - 1);
      part.up = moved[0];
      moved = moved >>> 1;
    end
    part.above = !moved[WideW-1] && moved[WideW-2:TW-1] != '0;
    part.below = moved[WideW-1] && !(&moved[WideW-2:TW-1]);
    part.value = moved[TW-1:0];
    return part;
  endfunction

  // 2^17 on the diagonal, less the rounded T, and whether it left the range
  function automatic logic [KtMantW:0] finish_t(t_part_t part, logic diagonal);
    logic signed [IdentW-1:0] difference;
    logic signed [KtMantW-1:0] result;
    logic outside;
    difference = (diagonal ? IdentW'(1 << 17) : '0) - IdentW'(part.value) - IdentW'(part.up);
    outside = part.above || part.below || difference > IdentW'(MantMax) || difference < -IdentW'(MantMax);
    if (part.above || (!part.below && difference < -IdentW'(MantMax))) begin
      result = -KtMantW'(MantMax);
    end else if (part.below || difference > IdentW'(MantMax)) begin
      result = KtMantW'(MantMax);
    end else begin
      result = KtMantW'(difference);
    end
    return {outside, result};
  endfunction

  function automatic p_half_t add_low(z_part_t z_value, logic signed [DotW-1:0] dot_value);
    p_half_t half;
    logic signed [PW-1:0] dot_wide;
    dot_wide = PW'(dot_value);
    half.low = (LowPW + 1)'(z_value.value[LowPW-1:0]) + (LowPW + 1)'(dot_wide[LowPW-1:0])
        + (LowPW + 1)'(z_value.up);
    half.z_high = z_value.value[PW-1:LowPW];
    half.dot_high = dot_wide[PW-1:LowPW];
    return half;
  endfunction

  function automatic logic signed [PW-1:0] add_high(p_half_t half);
    logic signed [HighPW-1:0] high;
    high = half.z_high + half.dot_high + HighPW'(half.low[LowPW]);
    return {high, half.low[LowPW-1:0]};
  endfunction

  meta_t meta1;
  logic valid1;
  t_part_t t_part_i[Lanes];
  t_part_t t_part_q[Lanes];
  p_half_t half1_i[Lanes];
  p_half_t half1_q[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= meta_valid[DotLatency];
    end
  end

  always_ff @(posedge clk) begin
    meta_t m;
    int amount;
    m = meta[DotLatency];
    amount = int'(m.shift);
    if (amount < -RowShiftMax) begin
      amount = -RowShiftMax;
    end
    meta1 <= m;
    for (int l = 0; l < Lanes; l++) begin
      t_part_i[l] <= shift_t(wide_t'(dot_sum[l].i), amount);
      t_part_q[l] <= shift_t(wide_t'(dot_sum[l].q), amount);
      half1_i[l] <= add_low(z_part_i[l], dot_sum[l].i);
      half1_q[l] <= add_low(z_part_q[l], dot_sum[l].q);
    end
  end

  // STAGE 2 R' AND P
  meta_t meta2;
  logic valid2;
  kt_cm18_t residual2[Lanes];
  kt_cp_t p2[Lanes];
  logic [Lanes-1:0] out_of_range;
  kt_cm18_t ident[Lanes];

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [KtMantW:0] finished_i;
      logic [KtMantW:0] finished_q;
      finished_i = finish_t(t_part_i[l], meta1.row[l] == meta1.col[l]);
      finished_q = finish_t(t_part_q[l], 1'b0);
      ident[l].i = finished_i[KtMantW-1:0];
      ident[l].q = finished_q[KtMantW-1:0];
      out_of_range[l] = meta1.ok[l] && (finished_i[KtMantW] || finished_q[KtMantW]);
    end
  end

  assign range_event = valid1 && meta1.residual && |out_of_range;
  assign range_event_buffer = meta1.buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
    end else begin
      valid2 <= valid1;
    end
  end

  always_ff @(posedge clk) begin
    meta2 <= meta1;
    for (int l = 0; l < Lanes; l++) begin
      residual2[l] <= ident[l];
      p2[l].i <= add_high(half1_i[l]);
      p2[l].q <= add_high(half1_q[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid1 && meta1.residual) begin
      for (int l = 0; l < Lanes; l++) begin
        if (meta1.ok[l]) begin
          r_mat[meta1.row[l]][meta1.col[l]] <= ident[l];
        end
      end
    end
  end

  // P WRITE
  // P is written from registers a stage after R', because each entry of P
  // loads every lane. Each half of each buffer has a register copy of its
  // own, so that no register bit drives all 512 entries.
  localparam int Halves = 2;

  typedef struct packed {
    logic [Lanes-1:0][KtLayerW-2:0] row;  // within the half
    logic [Lanes-1:0][KtLayerW-1:0] col;
    kt_cp_t [Lanes-1:0]             data;
  } p_write_t;

  logic [Buffers-1:0][Halves-1:0][Lanes-1:0] p_hit;  // lane l writes into the half
  (* keep *) p_write_t p_write[Buffers][Halves];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_hit <= '0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        for (int h = 0; h < Halves; h++) begin
          for (int l = 0; l < Lanes; l++) begin
            p_hit[b][h][l] <= valid1 && !meta1.residual && meta1.ok[l] && meta1.buffer == 1'(b)
                && meta1.row[l][KtLayerW-1] == 1'(h);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      for (int h = 0; h < Halves; h++) begin
        for (int l = 0; l < Lanes; l++) begin
          p_write[b][h].row[l] <= meta1.row[l][KtLayerW-2:0];
          p_write[b][h].col[l] <= meta1.col[l];
          p_write[b][h].data[l].i <= add_high(half1_i[l]);
          p_write[b][h].data[l].q <= add_high(half1_q[l]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Buffers; b++) begin
      for (int h = 0; h < Halves; h++) begin
        for (int l = 0; l < Lanes; l++) begin
          if (p_hit[b][h][l]) begin
            p_mat[b][{1'(h), p_write[b][h].row[l]}][p_write[b][h].col[l]] <= p_write[b][h].data[l];
          end
        end
      end
    end
  end

  // Rows of R' finish in order, so the count is the row of the last entry
  // written with j = U-1, plus one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_done <= '0;
    end else if (start) begin
      rows_done <= '0;
    end else if (valid1 && meta1.residual) begin
      for (int l = 0; l < Lanes; l++) begin
        if (meta1.ok[l] && CountW'(meta1.col[l]) + 1'b1 == CountW'(meta1.layers)) begin
          rows_done <= CountW'(meta1.row[l]) + 1'b1;
        end
      end
    end
  end

  // STAGE 3 L OF A TERM
  meta_t meta3;
  logic valid3;
  // The largest nbits over the group is nbits of the OR of the folded
  // components, so the stage keeps one OR word instead of eight counts.
  logic [PW-1:0] folded3;
  logic [Lanes-1:0] nonzero3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    logic [PW-1:0] folded;
    meta3 <= meta2;
    folded = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (meta2.ok[l]) begin
        folded |= p2[l].i[PW-1] ? ~p2[l].i : p2[l].i;
        folded |= p2[l].q[PW-1] ? ~p2[l].q : p2[l].q;
      end
      nonzero3[l] <= meta2.ok[l] && (p2[l].i != '0 || p2[l].q != '0);
    end
    folded3 <= folded;
  end

  logic [BitsW-1:0] group_bits;
  logic [BitsW-1:0] term_bits;
  logic term_nonzero;
  logic [BitsW-1:0] term_total_bits;
  logic term_total_nonzero;

  always_comb begin
    group_bits = '0;
    for (int b = 0; b < PW; b++) begin
      if (folded3[b]) begin
        group_bits = BitsW'(b + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid3 && !meta3.residual) begin
      if (meta3.first || group_bits > term_bits) begin
        term_bits <= group_bits;
      end
      term_nonzero <= term_total_nonzero;
    end
  end

  // The end of a term is registered once more before it reaches the
  // records and the sequencer, which keeps the exponent checks off this path.
  assign term_total_bits = (meta3.first || group_bits > term_bits) ? group_bits : term_bits;
  assign term_total_nonzero = |nonzero3 || (!meta3.first && term_nonzero);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_event <= 1'b0;
    end else begin
      term_event <= valid3 && !meta3.residual && meta3.last;
    end
    term_event_buffer <= meta3.buffer;
    term_event_final <= meta3.final_term;
    term_event_bits <= term_total_bits;
    term_event_nonzero <= term_total_nonzero;
  end

  // WEIGHTED NORM AND TEST
  logic norm_valid;
  logic norm_buffer;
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
      .in_terms  (buf_info[norm_buffer].terms),
      .in_tau    (buf_info[norm_buffer].tau),
      .out_valid (test_valid),
      .out_buffer(test_buffer),
      .out_pass  (test_pass),
      .out_error (test_error)
  );

  // HERMITIAN ROWS OF P
  // Row i takes P_ij for j >= i and conj(W_ji) below the diagonal, where the
  // conjugate is taken after the rounding, as the triangle above was rounded.
  // A row is rounded in two stages, the shift here and the increment of
  // sum_row in the next.
  function automatic kt_part_row_t round_row(kt_cp_t raw[Layers], logic [KtLayerW-1:0] row,
                                             logic [BitsW-1:0] bits, logic [4:0] layers);
    kt_part_row_t result;
    int shift;
    shift = int'(bits) - 17;
    for (int j = 0; j < Layers; j++) begin
      result[j].i = round_part(wide_t'(raw[j].i), shift);
      result[j].q = flip_part(round_part(wide_t'(raw[j].q), shift), j < int'(row));
      if (j == int'(row)) begin
        result[j].q = '0;
      end
      if (j >= int'(layers)) begin
        result[j] = '0;
      end
    end
    return result;
  endfunction

  // W PASS
  logic pass_valid;
  logic [KtLayerW-1:0] pass_index;
  kt_cp_t pass_raw[Layers];
  logic [BitsW-1:0] pass_shift_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else begin
      pass_valid <= seq_state == SeqPass;
    end
  end

  // The last row lands in W two cycles after it is read, a cycle ahead of
  // the first read of the next term.
  logic pass_part_valid;
  logic [KtLayerW-1:0] pass_part_index;
  kt_part_row_t pass_part;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_part_valid <= 1'b0;
    end else begin
      pass_part_valid <= pass_valid;
    end
  end

  always_ff @(posedge clk) begin
    pass_index <= pass_row[KtLayerW-1:0];
    pass_shift_bits <= pass_bits;
    for (int j = 0; j < Layers; j++) begin
      pass_raw[j] <= (j >= int'(pass_row)) ? p_mat[comp_buf][pass_row[KtLayerW-1:0]][j]
                                           : p_mat[comp_buf][j][pass_row[KtLayerW-1:0]];
    end
    pass_part_index <= pass_index;
    pass_part <= round_row(pass_raw, pass_index, pass_shift_bits, comp_layers);
    if (pass_part_valid) begin
      w_mat[pass_part_index] <= sum_row(pass_part);
    end
  end

  // The exponent and the checks of a term that is not the last.
  always_ff @(posedge clk) begin
    if (seq_state == SeqWaitTerm && term_event && term_event_buffer == comp_buf) begin
      pass_bits <= term_event_bits;
    end
  end

  // RECORDS
  logic signed [ExpW-1:0] new_exp;
  logic low_exp;

  assign new_exp = buf_exp[term_event_buffer] + ExpW'(term_event_bits) - ExpW'(34);
  assign low_exp = new_exp < buf_info[term_event_buffer].ze - ExpW'(ZeroBelow);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_busy <= '0;
      buf_fail <= '0;
      buf_tested <= '0;
      buf_pass <= '0;
      buf_done <= '0;
    end else begin
      if (start) begin
        buf_busy[comp_buf] <= 1'b1;
        buf_fail[comp_buf] <= 1'b0;
        buf_tested[comp_buf] <= 1'b0;
        buf_done[comp_buf] <= 1'b0;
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
      buf_info[comp_buf] <= slot_info[comp_slot];
      buf_exp[comp_buf] <= slot_info[comp_slot].ze;
    end
    if (term_event && !term_event_final) begin
      buf_exp[term_event_buffer] <= new_exp;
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
  logic [CountW-1:0] out_row;
  logic out_ready;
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
  kt_cp_t read_raw[Layers];
  kt_step_rsp_t read_info;
  logic [5:0] read_slot;
  logic [4:0] read_layers;
  logic [CountW-1:0] send_row;

  assign send_row = out_row;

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
    read_row <= send_row[KtLayerW-1:0];
    read_bits <= buf_bits[out_buf];
    read_slot <= out_info.slot;
    read_layers <= out_info.layers;
    read_info.tag <= out_info.tag;
    read_info.sc <= out_info.sc;
    read_info.pass <= out_pass;
    read_info.inv_exp <= out_pass ? KtShiftW'(out_exp) : '0;
    read_info.step_err <= out_pass ? buf_error[out_buf] : '0;
    for (int j = 0; j < Layers; j++) begin
      read_raw[j] <= (j >= int'(send_row)) ? p_mat[out_buf][send_row[KtLayerW-1:0]][j]
                                           : p_mat[out_buf][j][send_row[KtLayerW-1:0]];
    end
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
    part_data <= read_pass ? round_row(read_raw, read_row, read_bits, read_layers) : '0;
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
  assign unused_bits = ^{rsp.ready, meta2, meta3, comp_slot_info, out_info,
                         buf_error[comp_buf]};

endmodule
