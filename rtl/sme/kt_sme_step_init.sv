// Diagonal initializers of approximate mode: weighted row norms, alpha and the entries c_i 2^v_i.
module kt_sme_step_init
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    localparam int CW    = 41,  // c_i
    localparam int VW    = 8,   // v_i and Lz, signed
    localparam int CountW = KtLayerW + 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic        [                       4:0] layers,
    input  logic        [           KtMaxLayers-1:0] layer_used,  // j < layers, from a register
    input  logic                                     per_layer,  // Initialization 2
    input  logic        [                AlphaW-1:0] alpha,      // ALPHA, zero for alpha^opt
    output logic                                     row_read,   // row of A', a cycle later
    output logic        [                KtLayerW-1:0] row_index,
    input  kt_row_t                                  row_data,
    input  logic        [KtMaxLayers-1:0][KtLayerExpW-1:0] layer_exp,
    output logic                                     done,
    output logic        [                    CW-1:0] c_value    [KtMaxLayers],
    output logic signed [                    VW-1:0] v_value    [KtMaxLayers],
    output logic signed [                    VW-1:0] lz
);

  localparam int Layers = KtMaxLayers;
  localparam int SquareW = 2 * KtMantW;
  localparam int SW = 50;  // S_i
  localparam logic [SW-1:0] SMax = '1;
  localparam int TermW = 88;  // a weighted square before its clamp
  localparam int RecipW = 18;
  localparam int QW = 7;  // bit counts up to 74
  localparam int UW = 19;  // u_i
  localparam int FW = 76;  // F
  localparam int ChunkW = 17;
  localparam int DiagMin = 1 << 15;

  typedef enum logic [2:0] {
    InitIdle,
    InitRows,  // S_i and ra_i per layer
    InitNorm,  // F and its reciprocal
    InitEntries,  // c_i and v_i per layer
    InitDone
  } init_state_e;

  init_state_e state;
  logic [CountW-1:0] feed;
  logic [CountW-1:0] stored;
  logic [CountW-1:0] summed;
  logic auto_alpha;

  assign auto_alpha = !per_layer && alpha == '0;

  // reciprocal operand of x > 0 with q = nbits(x): top bit at 17
  function automatic logic [RecipW-1:0] normalize(logic [FW-1:0] value, logic [QW-1:0] bits);
    if (bits >= QW'(RecipW)) begin
      return RecipW'(value >> (bits - QW'(RecipW)));
    end
    return RecipW'(value << (QW'(RecipW) - bits));
  endfunction

  function automatic logic [QW-1:0] count_bits(logic [FW-1:0] value);
    logic [QW-1:0] bits;
    bits = '0;
    for (int b = 0; b < FW; b++) begin
      if (value[b]) begin
        bits = QW'(b + 1);
      end
    end
    return bits;
  endfunction

  // ROWS
  // One row of A' per cycle: the row is taken, then squares, weighted
  // terms, two sums. The diagonal's reciprocal runs beside them and lands
  // one cycle later.
  logic feed_valid;
  logic [KtLayerW-1:0] feed_layer;
  logic [KtMantW-2:0] diag;
  logic row_taken;
  logic [KtLayerW-1:0] taken_layer;
  logic [Layers-1:0] taken_column;  // j == taken_layer
  logic [KtMantW-2:0] taken_diag;
  logic [QW-1:0] diag_bits;
  kt_row_t taken_row;

  assign feed_valid = state == InitRows && feed < CountW'(layers);
  assign feed_layer = feed[KtLayerW-1:0];
  assign row_read = feed_valid;
  assign row_index = feed_layer;
  assign diag = (row_data[taken_layer].i < KtMantW'(DiagMin)) ? (KtMantW - 1)'(DiagMin)
                                                             : row_data[taken_layer].i[KtMantW-2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_taken <= 1'b0;
    end else begin
      row_taken <= feed_valid;
    end
  end

  // The row arrives from the intake's RAM a cycle after its read.
  always_ff @(posedge clk) begin
    taken_layer <= feed_layer;
    for (int j = 0; j < Layers; j++) begin
      taken_column[j] <= KtLayerW'(j) == feed_layer;
    end
  end

  assign taken_diag = diag;

  // The masks come from registers, because the layer count and the row
  // index would drive every entry ahead of the multipliers.
  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      taken_row[j] = layer_used[j] ? row_data[j] : '0;
      if (taken_column[j]) begin
        taken_row[j].q = '0;
      end
    end
  end

  assign diag_bits = count_bits(FW'(taken_diag));

  logic [SquareW:0] square1[Layers];
  logic signed [Layers-1:0][VW-1:0] weight1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < Layers; j++) begin
      square1[j] <= (SquareW + 1)'(SquareW'(taken_row[j].i * taken_row[j].i))
          + (SquareW + 1)'(SquareW'(taken_row[j].q * taken_row[j].q));
      weight1[j] <= 2 * (VW'(layer_exp[j]) - VW'(layer_exp[taken_layer])) - VW'(10);
    end
  end

  function automatic logic [SW-1:0] weigh(logic [SquareW:0] value, logic signed [VW-1:0] weight);
    logic [TermW-1:0] wide;
    int amount;
    amount = int'(weight);
    if (amount >= 0) begin
      wide = TermW'(value) << ((amount > TermW - SquareW - 1) ? TermW - SquareW - 1 : amount);
      return (wide > TermW'(SMax)) ? SMax : SW'(wide);
    end
    amount = -amount;
    return SW'(TermW'(value) >> ((amount > SquareW + 1) ? SquareW + 1 : amount));
  endfunction

  logic [SW-1:0] term2[Layers];

  always_ff @(posedge clk) begin
    for (int j = 0; j < Layers; j++) begin
      term2[j] <= weigh(square1[j], weight1[j]);
    end
  end

  // The 16 terms are reduced in carry-save form, three full adders per
  // term and no carry chain. The final sum takes two stages, the lower half
  // first, so no carry runs over more than half the word at any speed of
  // adder that synthesis picks. The clamp looks at the bits above SW only.
  // 16 terms below 2^SW cannot carry out of SumW bits.
  localparam int SumW = SW + 4;
  localparam int LowW = SumW / 2;

  typedef logic [SumW-1:0] sum_word_t;

  function automatic sum_word_t [1:0] add3(sum_word_t a, sum_word_t b, sum_word_t c);
    sum_word_t [1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic sum_word_t [1:0] add4(sum_word_t a, sum_word_t b, sum_word_t c, sum_word_t d);
    sum_word_t [1:0] first;
    first = add3(a, b, c);
    return add3(first[0], first[1], d);
  endfunction

  sum_word_t [7:0] level1;
  sum_word_t [3:0] level2;
  sum_word_t [1:0] level3;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      level1[2*g+:2] = add4(SumW'(term2[4*g]), SumW'(term2[4*g+1]), SumW'(term2[4*g+2]),
                            SumW'(term2[4*g+3]));
    end
    for (int g = 0; g < 2; g++) begin
      level2[2*g+:2] = add4(level1[4*g], level1[4*g+1], level1[4*g+2], level1[4*g+3]);
    end
    level3 = add4(level2[0], level2[1], level2[2], level2[3]);
  end

  sum_word_t saved3;
  sum_word_t carried3;

  always_ff @(posedge clk) begin
    saved3 <= level3[0];
    carried3 <= level3[1];
  end

  logic [LowW:0] low4;
  logic [SumW-LowW-1:0] high_saved4;
  logic [SumW-LowW-1:0] high_carried4;

  always_ff @(posedge clk) begin
    low4 <= (LowW + 1)'(saved3[LowW-1:0]) + (LowW + 1)'(carried3[LowW-1:0]);
    high_saved4 <= saved3[SumW-1:LowW];
    high_carried4 <= carried3[SumW-1:LowW];
  end

  sum_word_t sum_all;
  logic [SW-1:0] sum5;

  assign sum_all = {high_saved4 + high_carried4 + (SumW - LowW)'(low4[LowW]), low4[LowW-1:0]};

  always_ff @(posedge clk) begin
    sum5 <= (sum_all > SumW'(SMax)) ? SMax : SW'(sum_all);
  end

  // diagonal reciprocal, five cycles, so it meets S_i as it leaves the sum
  logic ra_valid;
  logic [KtLayerW+QW-1:0] ra_tag;
  logic [RecipW-1:0] ra;

  kt_recip #(
      .TAG_WIDTH(KtLayerW + QW)
  ) u_diag_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (row_taken),
      .in_tag   ({taken_layer, diag_bits}),
      .in_data  (normalize(FW'(taken_diag), diag_bits)),
      .out_valid(ra_valid),
      .out_tag  (ra_tag),
      .out_data (ra)
  );

  logic [SW-1:0] s_value[Layers];
  logic [RecipW-1:0] ra_value[Layers];
  logic [QW-1:0] qa_value[Layers];
  logic [KtMantW-2:0] a_value[Layers];

  always_ff @(posedge clk) begin
    if (ra_valid) begin
      s_value[ra_tag[KtLayerW+QW-1:QW]] <= sum5;
      ra_value[ra_tag[KtLayerW+QW-1:QW]] <= ra;
      qa_value[ra_tag[KtLayerW+QW-1:QW]] <= ra_tag[QW-1:0];
    end
    if (row_taken) begin
      a_value[taken_layer] <= taken_diag;
    end
  end

  // FROBENIUS NORM
  // F = sum of S_i u_i 4^(17 - qa_i), with u_i = rnd(ra_i^2, 18). S_i is
  // split into three chunks so that each product stays near 18 x 18 bits.
  logic f1;
  logic [2*RecipW-1:0] ra_square1;
  logic [SW-1:0] s_f1;
  logic [QW-1:0] qa_f1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1 <= 1'b0;
    end else begin
      f1 <= ra_valid;
    end
    ra_square1 <= (2 * RecipW)'(ra) * (2 * RecipW)'(ra);
    s_f1 <= sum5;
    qa_f1 <= ra_tag[QW-1:0];
  end

  logic f2;
  (* keep *) logic [UW-1:0] u2[3];  // one copy per chunk product
  logic [SW-1:0] s_f2;
  logic [QW-1:0] qa_f2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f2 <= 1'b0;
    end else begin
      f2 <= f1;
    end
    for (int k = 0; k < 3; k++) begin
      u2[k] <= UW'((ra_square1 + (2 * RecipW)'(1 << 17)) >> 18);
    end
    s_f2 <= s_f1;
    qa_f2 <= qa_f1;
  end

  logic f3;
  logic [ChunkW+UW-1:0] chunk3[3];
  logic [QW-1:0] qa_f3;
  logic [3*ChunkW-1:0] s_chunks;

  assign s_chunks = (3 * ChunkW)'(s_f2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f3 <= 1'b0;
    end else begin
      f3 <= f2;
    end
    for (int k = 0; k < 3; k++) begin
      chunk3[k] <= (ChunkW + UW)'(s_chunks[k*ChunkW+:ChunkW]) * (ChunkW + UW)'(u2[k]);
    end
    qa_f3 <= qa_f2;
  end

  logic f4;
  logic [FW-1:0] product4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f4 <= 1'b0;
    end else begin
      f4 <= f3;
    end
    product4 <= ((FW'(chunk3[2]) << (2 * ChunkW)) + (FW'(chunk3[1]) << ChunkW) + FW'(chunk3[0]))
        << (2 * (17 - int'(qa_f3)));
  end

  // F is accumulated in two halves. The carry out of the low half enters
  // the high half a cycle later, and the last one has landed a cycle after
  // the last term.
  localparam int NormLowW = FW / 2;
  localparam int NormHighW = FW - NormLowW;

  logic [FW-1:0] norm_f;
  logic [NormLowW-1:0] norm_low;
  logic [NormHighW-1:0] norm_high;
  logic norm_carry;
  logic [FW-1:0] norm_term;

  assign norm_term = f4 ? product4 : '0;
  assign norm_f = {norm_high, norm_low};

  always_ff @(posedge clk) begin
    if (start) begin
      norm_low <= '0;
      norm_high <= '0;
      norm_carry <= 1'b0;
    end else begin
      {norm_carry, norm_low} <= (NormLowW + 1)'(norm_low) + (NormLowW + 1)'(norm_term[NormLowW-1:0]);
      norm_high <= norm_high + norm_term[FW-1:NormLowW] + NormHighW'(norm_carry);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summed <= '0;
    end else if (start) begin
      summed <= '0;
    end else if (f4) begin
      summed <= summed + 1'b1;
    end
  end

  // reciprocal of F
  // The last carry, the bit count and the normalization of F take a stage
  // each, so the reciprocal starts three cycles after the last term has
  // been added.
  logic norm_ready;
  logic norm_issued;
  logic [2:0] norm_settled;
  logic [QW-1:0] norm_bits;
  logic [QW-1:0] norm_tag;
  logic [RecipW-1:0] norm_operand;
  logic [QW-1:0] qf;
  logic gf_valid;
  logic [RecipW-1:0] gf_out;
  logic [RecipW-1:0] gf;
  logic [QW-1:0] gf_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_settled <= '0;
    end else begin
      norm_settled <= {norm_settled[1:0], state == InitNorm && summed == CountW'(layers)};
    end
  end

  always_ff @(posedge clk) begin
    norm_bits <= count_bits(norm_f);
    norm_tag <= norm_bits;
    norm_operand <= normalize(norm_f, norm_bits);
  end

  assign norm_ready = state == InitNorm && norm_settled[2] && !norm_issued;

  kt_recip #(
      .TAG_WIDTH(QW)
  ) u_norm_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (norm_ready),
      .in_tag   (norm_tag),
      .in_data  (norm_operand),
      .out_valid(gf_valid),
      .out_tag  (gf_tag),
      .out_data (gf_out)
  );

  always_ff @(posedge clk) begin
    if (gf_valid) begin
      gf <= gf_out;
      qf <= gf_tag;
    end
  end

  // ENTRIES
  // Per layer: the reciprocal of S_i for Initialization 2, then one
  // product, and for alpha^opt a second one by U. S_i is read and counted
  // in one stage and normalized in the next, ahead of the reciprocal.
  logic entry_valid;
  logic [KtLayerW-1:0] entry_layer;
  logic [1:0] row_valid;
  logic [KtLayerW-1:0] row_layer[2];
  logic [SW-1:0] row_norm;
  logic [QW-1:0] row_bits[2];
  logic [RecipW-1:0] row_operand;

  assign entry_valid = state == InitEntries && feed < CountW'(layers);
  assign entry_layer = feed[KtLayerW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= '0;
    end else begin
      row_valid <= {row_valid[0], entry_valid};
    end
  end

  always_ff @(posedge clk) begin
    row_layer[0] <= entry_layer;
    row_norm <= s_value[entry_layer];
    row_bits[0] <= count_bits(FW'(s_value[entry_layer]));
    row_layer[1] <= row_layer[0];
    row_bits[1] <= row_bits[0];
    row_operand <= normalize(FW'(row_norm), row_bits[0]);
  end

  logic gs_valid;
  logic [KtLayerW+QW-1:0] gs_tag;
  logic [RecipW-1:0] gs;

  kt_recip #(
      .TAG_WIDTH(KtLayerW + QW)
  ) u_row_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (row_valid[1]),
      .in_tag   ({row_layer[1], row_bits[1]}),
      .in_data  (row_operand),
      .out_valid(gs_valid),
      .out_tag  (gs_tag),
      .out_data (gs)
  );

  // The operands of the entry product are selected a stage ahead of it.
  // For alpha^opt the factor U goes into gF first, which is ready long
  // before the first entry, so c_i takes one product only.
  localparam int FactorW = RecipW + 5;

  logic [FactorW-1:0] gf_scaled;

  always_ff @(posedge clk) begin
    gf_scaled <= FactorW'(gf) * FactorW'(layers);
  end

  logic e1;
  logic [KtLayerW-1:0] layer_e1;
  logic [FactorW-1:0] factor_e1;
  logic [RecipW-1:0] recip_e1;
  logic signed [VW-1:0] v_e1;

  always_ff @(posedge clk) begin
    logic [KtLayerW-1:0] layer;
    layer = gs_tag[KtLayerW+QW-1:QW];
    if (!rst_n) begin
      e1 <= 1'b0;
    end else begin
      e1 <= gs_valid;
    end
    layer_e1 <= layer;
    if (per_layer) begin
      factor_e1 <= FactorW'(a_value[layer]);
      recip_e1 <= gs;
      v_e1 <= -VW'(10) - VW'(gs_tag[QW-1:0]);
    end else if (auto_alpha) begin
      factor_e1 <= gf_scaled;
      recip_e1 <= ra_value[layer];
      v_e1 <= VW'(23) - VW'(qf) - VW'(qa_value[layer]);
    end else begin
      factor_e1 <= FactorW'(alpha);
      recip_e1 <= ra_value[layer];
      v_e1 <= -VW'(14) - VW'(qa_value[layer]);
    end
  end

  // The product is split at bit 9 of the reciprocal into two
  // FactorW x 9 products, which are added in the next stage.
  localparam int SplitW = RecipW / 2;
  localparam int PartialW = FactorW + SplitW;

  logic e2;
  logic [KtLayerW-1:0] layer_e2;
  logic [PartialW-1:0] low_e2;
  logic [PartialW-1:0] high_e2;
  logic signed [VW-1:0] v_e2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e2 <= 1'b0;
    end else begin
      e2 <= e1;
    end
    layer_e2 <= layer_e1;
    low_e2 <= PartialW'(factor_e1) * PartialW'(recip_e1[SplitW-1:0]);
    high_e2 <= PartialW'(factor_e1) * PartialW'(recip_e1[RecipW-1:SplitW]);
    v_e2 <= v_e1;
  end

  logic e3;
  logic [KtLayerW-1:0] layer_e3;
  logic [CW-1:0] c_e3;
  logic signed [VW-1:0] v_e3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e3 <= 1'b0;
    end else begin
      e3 <= e2;
    end
    layer_e3 <= layer_e2;
    c_e3 <= (CW'(high_e2) << SplitW) + CW'(low_e2);
    v_e3 <= v_e2;
  end

  always_ff @(posedge clk) begin
    if (e3) begin
      c_value[layer_e3] <= c_e3;
      v_value[layer_e3] <= v_e3;
    end
    if (start) begin
      lz <= -VW'(127);
    end else if (e3) begin
      logic signed [VW-1:0] term;
      term = VW'(count_bits(FW'(c_e3))) + v_e3;
      if (stored == '0 || term > lz) begin
        lz <= term;
      end
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= InitIdle;
      feed <= '0;
      stored <= '0;
      norm_issued <= 1'b0;
    end else begin
      case (state)
        InitIdle: begin
          if (start) begin
            state <= InitRows;
            feed <= '0;
            stored <= '0;
          end
        end
        InitRows: begin
          feed <= feed + CountW'(feed_valid);
          stored <= stored + CountW'(ra_valid);
          if (stored == CountW'(layers)) begin
            state <= auto_alpha ? InitNorm : InitEntries;
            feed <= '0;
            stored <= '0;
            norm_issued <= 1'b0;
          end
        end
        InitNorm: begin
          norm_issued <= norm_issued || norm_ready;
          if (gf_valid) begin
            state <= InitEntries;
          end
        end
        InitEntries: begin
          feed <= feed + CountW'(entry_valid);
          stored <= stored + CountW'(e3);
          if (stored == CountW'(layers)) begin
            state <= InitDone;
          end
        end
        InitDone: state <= InitIdle;
        default: state <= InitIdle;
      endcase
    end
  end

  assign done = state == InitDone;

endmodule
