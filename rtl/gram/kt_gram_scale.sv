// Line assembly into the result store, and the per-subcarrier layer and matched-filter exponents.
module kt_gram_scale
  import kt_pkg::*;
  import kt_gram_pkg::*;
#(
    parameter  int Lanes  = 256,
    localparam int Groups = Lanes / 16
) (
    input logic clk,
    input logic rst_n,

    // ARRAY SUMS
    // the operand bank of the token is spent in the array
    /* verilator lint_off UNUSEDSIGNAL */
    input gram_token_t                   next_token,
    input gram_token_t                   sum_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input gram_acc_t   [Groups-1:0]      sum_value,
    input logic        [Groups-1:0][5:0] sum_bits,
    input logic        [Groups-1:0]      sum_nonzero,

    // BANK RECORDS
    input kt_sc_flags_t [GramBanks-1:0]       bank_flags,
    input logic         [GramBanks-1:0][37:0] bank_nq,

    // RESULT STORE WRITE
    output logic                                               store_en,
    output logic      [GramStoreParts-1:0][GramStoreAddrW-1:0] store_addr,
    output gram_acc_t [      GramCols-1:0]                     store_data,

    // EXPONENTS OF A FINISHED SUBCARRIER
    output logic                                           done_valid,
    output logic        [            1:0]                  done_bank,
    output logic        [KtMaxLayers-1:0][KtLayerExpW-1:0] done_exp,
    output logic        [KtMaxLayers-1:0][   KtNoiseW-1:0] done_noise,
    output logic        [KtMaxLayers-1:0][   KtShiftW-1:0] done_noise_exp,
    output logic signed [KtMaxLayers-1:0][    KtMantW-1:0] done_diag,
    output logic signed [   KtShiftW-1:0]                  done_mf_exp
);

  localparam int LanesLog2 = $clog2(Lanes);
  localparam int GroupBits = $clog2(Groups);
  localparam logic [KtMantW-1:0] One = KtMantW'(1 << 16);
  localparam int FinishStages = 5;

  // COLUMN SOURCES
  // Column c of a line takes slot c mod g in chunk c / g, with g = Lanes / B.
  logic [2:0] groups_log2;
  gram_acc_t column_value[GramCols];
  logic [5:0] column_bits[GramCols];
  logic column_nonzero[GramCols];
  logic [GramCols-1:0] column_hit;

  assign groups_log2 = 3'(LanesLog2 - 4) - 3'(sum_token.size);

  for (genvar column = 0; column < GramCols; column++) begin : g_column
    logic [3:0] slot;
    logic [3:0] chunk;

    assign slot = 4'(column) & ((4'd1 << groups_log2) - 4'd1);
    assign chunk = 4'(column >> groups_log2);
    assign column_value[column] = sum_value[slot[GroupBits-1:0]];
    assign column_bits[column] = sum_bits[slot[GroupBits-1:0]];
    assign column_nonzero[column] = sum_nonzero[slot[GroupBits-1:0]];
    assign column_hit[column] = sum_token.valid && (chunk == sum_token.chunk);
  end

  // LINE ASSEMBLY
  gram_acc_t line_buffer[GramCols];
  logic [4:0] line_index;

  always_ff @(posedge clk) begin
    for (int column = 0; column < GramCols; column++) begin
      if (column_hit[column]) begin
        line_buffer[column] <= column_value[column];
      end
    end
  end

  always_comb begin
    for (int column = 0; column < GramCols; column++) begin
      store_data[column] = column_hit[column] ? column_value[column] : line_buffer[column];
    end
  end

  // The write address is formed a cycle early from the next token, in one
  // register per store part. The copies keep each address net at a few macro
  // pins, and the keep attribute stops synthesis from merging them.
  assign line_index = (next_token.kind == GRAM_MF) ? 5'(GramMfLine) + 5'(next_token.line)
                                                   : 5'(next_token.line);
  assign store_en = sum_token.valid && sum_token.line_last && (sum_token.kind != GRAM_DIAG);

  for (genvar part = 0; part < GramStoreParts; part++) begin : g_store_addr
    (* keep *) logic [GramStoreAddrW-1:0] addr_copy;

    always_ff @(posedge clk) begin
      addr_copy <= GramStoreAddrW'(next_token.bank * GramLines) + GramStoreAddrW'(line_index);
    end

    assign store_addr[part] = addr_copy;
  end

  // DIAGONAL AND MATCHED-FILTER MAGNITUDES
  logic signed [KtAccW-1:0] diag_value[KtMaxLayers];
  logic [5:0] mf_bits[KtMaxLayers];
  logic [KtMaxLayers-1:0] mf_nonzero;

  always_ff @(posedge clk) begin
    for (int column = 0; column < GramCols; column++) begin
      if (column_hit[column] && sum_token.kind == GRAM_DIAG) begin
        diag_value[column] <= column_value[column].i;
      end
      if (column_hit[column] && sum_token.kind == GRAM_MF) begin
        if (sum_token.line == '0) begin
          mf_bits[column] <= column_bits[column];
          mf_nonzero[column] <= column_nonzero[column];
        end else begin
          if (column_bits[column] > mf_bits[column]) begin
            mf_bits[column] <= column_bits[column];
          end
          mf_nonzero[column] <= mf_nonzero[column] || column_nonzero[column];
        end
      end
    end
  end

  // FINISH PIPELINE
  // A subcarrier enters one cycle after its last sums land. The next
  // subcarrier's diagonal can land in that same cycle, which is safe because
  // the first stage samples the old values at that edge.
  logic [FinishStages-1:0] finish_valid;
  logic [1:0] finish_bank[FinishStages];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_valid <= '0;
    end else begin
      finish_valid <= {finish_valid[FinishStages-2:0], sum_token.valid && sum_token.sc_last};
    end
  end

  always_ff @(posedge clk) begin
    finish_bank[0] <= sum_token.bank;
    for (int stage = 1; stage < FinishStages; stage++) begin
      finish_bank[stage] <= finish_bank[stage-1];
    end
  end

  // layer classes of the subcarrier in the first stage

  logic [KtMaxLayers-1:0] in_range;
  logic [KtMaxLayers-1:0] zero_column;
  logic [37:0] nq;
  logic [3:0][37:0] nq_padded;
  logic [3:0][4:0] layers_padded;
  logic [3:0][KtMaxLayers-1:0] zero_padded;

  // bank records padded to four banks with zeros
  always_comb begin
    nq_padded = '0;
    layers_padded = '0;
    zero_padded = '0;
    nq_padded[GramBanks-1:0] = bank_nq;
    for (int bank = 0; bank < GramBanks; bank++) begin
      layers_padded[bank] = bank_flags[bank].layers;
      zero_padded[bank]   = bank_flags[bank].zero_column;
    end
  end

  assign nq = nq_padded[finish_bank[0]];

  always_comb begin
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      in_range[layer] = 5'(layer) < layers_padded[finish_bank[0]];
    end
  end

  assign zero_column = zero_padded[finish_bank[0]] & in_range;

  // stage 1: regularized diagonal
  logic signed [KtAccW-1:0] a_diag[KtMaxLayers];
  logic [5:0] s1_bits[KtMaxLayers];
  logic [KtMaxLayers-1:0] s1_live;
  logic [KtMaxLayers-1:0] s1_zero;
  logic [KtMaxLayers-1:0] s1_nonzero;
  logic [37:0] s1_nq;
  logic [5:0] s1_nq_bits;

  always_ff @(posedge clk) begin
    if (finish_valid[0]) begin
      for (int layer = 0; layer < KtMaxLayers; layer++) begin
        a_diag[layer]  <= diag_value[layer] + KtAccW'(nq);
        s1_bits[layer] <= mf_bits[layer];
      end
      s1_live <= in_range & ~zero_column;
      s1_zero <= zero_column;
      s1_nonzero <= mf_nonzero;
      s1_nq <= nq;
      s1_nq_bits <= gram_bits(KtAccW'(nq));
    end
  end

  // stage 2: layer exponents e_i = floor((nbits(A_ii) + 1) / 2)
  logic [KtLayerExpW-1:0] s2_exp[KtMaxLayers];
  logic signed [KtAccW-1:0] s2_diag[KtMaxLayers];
  logic [5:0] s2_bits[KtMaxLayers];
  logic [KtMaxLayers-1:0] s2_live;
  logic [KtMaxLayers-1:0] s2_zero;
  logic [KtMaxLayers-1:0] s2_nonzero;
  logic [37:0] s2_nq;
  logic [5:0] s2_nq_bits;

  always_ff @(posedge clk) begin
    if (finish_valid[1]) begin
      for (int layer = 0; layer < KtMaxLayers; layer++) begin
        logic [5:0] diag_bits;
        diag_bits = gram_bits(a_diag[layer]);
        s2_exp[layer]  <= s1_live[layer] ? KtLayerExpW'((7'(diag_bits) + 7'd1) >> 1) : '0;
        s2_diag[layer] <= a_diag[layer];
        s2_bits[layer] <= s1_bits[layer];
      end
      s2_live <= s1_live;
      s2_zero <= s1_zero;
      s2_nonzero <= s1_nonzero;
      s2_nq <= s1_nq;
      s2_nq_bits <= s1_nq_bits;
    end
  end

  // stage 3: first rounding step and matched-filter candidates
  // The noise mantissa rnd(nq, nbits(nq) - 17) is shared by every layer, and
  // each layer's exponent is ne_i = nbits(nq) - 17 - 2 e_i.
  logic [KtLayerExpW-1:0] s3_exp[KtMaxLayers];
  logic signed [GramZW-1:0] s3_diag_z[KtMaxLayers];
  logic signed [GramZW-1:0] s3_noise_z;
  logic signed [KtShiftW-1:0] s3_noise_exp[KtMaxLayers];
  logic s3_noise_zero;
  logic signed [6:0] s3_lead[KtMaxLayers];
  logic [KtMaxLayers-1:0] s3_live;
  logic [KtMaxLayers-1:0] s3_zero;
  logic [KtMaxLayers-1:0] s3_candidate;

  always_ff @(posedge clk) begin
    if (finish_valid[2]) begin
      for (int layer = 0; layer < KtMaxLayers; layer++) begin
        s3_exp[layer] <= s2_exp[layer];
        s3_diag_z[layer] <= gram_shift(s2_diag[layer], GramShiftW'(2 * s2_exp[layer]));
        s3_noise_exp[layer] <= KtShiftW'(s2_nq_bits) - KtShiftW'(17) - KtShiftW'({s2_exp[layer], 1'b0});
        s3_lead[layer] <= 7'(s2_bits[layer]) - 7'(s2_exp[layer]);
      end
      s3_noise_z <= gram_shift(KtAccW'(s2_nq), GramShiftW'(s2_nq_bits));
      s3_noise_zero <= s2_nq == '0;
      s3_live <= s2_live;
      s3_zero <= s2_zero;
      s3_candidate <= s2_live & s2_nonzero;
    end
  end

  // stage 4: saturation, substitution of zero columns, first half of the maximum
  logic signed [6:0] s4_lead[4];
  logic [3:0] s4_candidate;

  always_ff @(posedge clk) begin
    if (finish_valid[3]) begin
      for (int layer = 0; layer < KtMaxLayers; layer++) begin
        if (s3_zero[layer]) begin
          done_diag[layer] <= One;
          done_noise[layer] <= KtNoiseW'(1 << 16);
          done_noise_exp[layer] <= -KtShiftW'(17);
        end else if (s3_live[layer]) begin
          done_diag[layer] <= gram_sat18(s3_diag_z[layer]);
          done_noise[layer] <= s3_noise_zero ? '0 : gram_usat17(s3_noise_z);
          done_noise_exp[layer] <= s3_noise_zero ? '0 : s3_noise_exp[layer];
        end else begin
          done_diag[layer] <= '0;
          done_noise[layer] <= '0;
          done_noise_exp[layer] <= '0;
        end
        done_exp[layer] <= s3_exp[layer];
      end
      for (int quarter = 0; quarter < 4; quarter++) begin
        logic signed [6:0] best;
        logic found;
        best  = '0;
        found = 1'b0;
        for (int layer = 4 * quarter; layer < 4 * quarter + 4; layer++) begin
          if (s3_candidate[layer] && (!found || s3_lead[layer] > best)) begin
            best  = s3_lead[layer];
            found = 1'b1;
          end
        end
        s4_lead[quarter] <= best;
        s4_candidate[quarter] <= found;
      end
    end
  end

  // stage 5: F = L - 16, or 0 when every matched-filter component is zero
  always_ff @(posedge clk) begin
    if (finish_valid[4]) begin
      logic signed [6:0] best;
      logic found;
      best  = '0;
      found = 1'b0;
      for (int quarter = 0; quarter < 4; quarter++) begin
        if (s4_candidate[quarter] && (!found || s4_lead[quarter] > best)) begin
          best  = s4_lead[quarter];
          found = 1'b1;
        end
      end
      done_mf_exp <= found ? KtShiftW'(best) - KtShiftW'(16) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= finish_valid[4];
    end
  end

  always_ff @(posedge clk) begin
    done_bank <= finish_bank[4];
  end

endmodule
