// Complex multiply-accumulate lanes shared by every step of a Cholesky core.
module kt_chol_mac
  import kt_pkg::*;
  import kt_chol_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic                                   in_first,
    input  logic                                   in_last,
    input  logic                                   in_mac,     // term k is part of the sum
    input  kt_chol_tag_t                           in_tag,
    input  kt_cm18_t     [Lanes-1:0]               l_word,     // column k of L
    input  kt_cm26_t     [Lanes-1:0]               m_word,     // row k of M
    input  kt_cm18_t     [Lanes-1:0]               a_word,     // row j of A'
    output logic                                   out_valid,
    output kt_chol_tag_t                           out_tag,
    output logic         [Lanes-1:0][3:0][RkW-1:0] out_rk,     // out_tag.rk, see g_rk
    output kt_cacc_t     [Lanes-1:0]               out_acc
);

  localparam int ProdW = 2 * MW;
  localparam int InitW = AccW - 16;
  localparam int LoadShift = 17;
  localparam int HalfOpW = MW / 2;  // a = ah 2^13 + al, b = bh 2^13 + bl, al and bl unsigned
  localparam int PartW = 2 * HalfOpW + 1;

  // named signed element types keep array selects signed
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [InitW-1:0] init_t;

  function automatic kt_cm26_t widen(input kt_cm18_t value);
    kt_cm26_t wide;
    wide.i = MW'(value.i);
    wide.q = MW'(value.q);
    return wide;
  endfunction

  function automatic kt_cm26_t negate(input kt_cm26_t value);
    kt_cm26_t negated;
    negated.i = -value.i;
    negated.q = -value.q;
    return negated;
  endfunction

  // order: al bl, al bh, ah bl, ah bh
  function automatic part_t [3:0] parts(input logic signed [MW-1:0] a,
                                        input logic signed [MW-1:0] b);
    logic signed [  HalfOpW:0] a_low;
    logic signed [  HalfOpW:0] b_low;
    logic signed [HalfOpW-1:0] a_high;
    logic signed [HalfOpW-1:0] b_high;
    a_low = {1'b0, a[HalfOpW-1:0]};
    b_low = {1'b0, b[HalfOpW-1:0]};
    a_high = a[MW-1:HalfOpW];
    b_high = b[MW-1:HalfOpW];
    parts[0] = part_t'(a_low) * part_t'(b_low);
    parts[1] = part_t'(a_low) * part_t'(b_high);
    parts[2] = part_t'(a_high) * part_t'(b_low);
    parts[3] = part_t'(a_high) * part_t'(b_high);
  endfunction

  // STAGE 1 OPERANDS
  // The factorization negates b and the substitution its second operand L_ik, so that their sums
  // come out negated without a stage of their own. A step without terms zeroes both operands,
  // since the word it reads may not have been written yet.
  // The initial value carries the rounding bias of the tail: 2^16 for the factorization, 2^16 - 1
  // for the negated substitution sum, and for a row of P half of 2^sx, less one where the entry
  // is conjugated before and after rounding.
  kt_cm26_t [Lanes-1:0] a_next;
  kt_cm26_t [Lanes-1:0] b_next;
  init_t [1:0] init_next[Lanes];

  // Every product has its own copy of both operands, because a shared operand register drives
  // the partial products of two multipliers. keep stops synthesis from merging the copies.
  (* keep *) logic signed [MW-1:0] a_op[Lanes][4];
  (* keep *) logic signed [MW-1:0] b_op[Lanes][4];
  init_t [1:0] init_op[Lanes];
  logic op_valid;
  logic op_first;
  logic op_last;
  logic op_conj;
  kt_chol_tag_t op_tag;

  always_comb begin
    init_t half;
    half = init_t'(1) <<< (in_tag.sx - 1'b1);
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (in_tag.step)
        KT_STEP_FACTOR: begin
          a_next[lane] = widen(l_word[lane]);
          b_next[lane] = negate(widen(l_word[in_tag.index]));
        end
        KT_STEP_SUBST: begin
          a_next[lane] = m_word[lane];
          b_next[lane] = negate(widen(l_word[in_tag.index]));
        end
        KT_STEP_DIAG: begin
          a_next[lane] = m_word[lane];
          b_next[lane] = m_word[lane];
        end
        default: begin
          a_next[lane] = m_word[lane];
          b_next[lane] = m_word[in_tag.index];
        end
      endcase
      if (!in_mac) begin
        a_next[lane] = '0;
        b_next[lane] = '0;
      end

      unique case (in_tag.step)
        KT_STEP_FACTOR: begin
          // conj(A'_ji) 2^17, plus the loading on the diagonal
          init_next[lane][0] = (init_t'(a_word[lane].i) <<< LoadShift) + init_t'(1 << 16);
          init_next[lane][1] = -(init_t'(a_word[lane].q) <<< LoadShift) + init_t'(1 << 16);
          if (in_tag.loaded && (IdxW'(lane) == in_tag.index)) begin
            init_next[lane][0] = init_next[lane][0] + (init_t'(KtLoading) <<< LoadShift);
          end
        end
        KT_STEP_SUBST: begin
          init_next[lane][0] = init_t'((1 << 16) - 1);
          init_next[lane][1] = init_t'((1 << 16) - 1);
        end
        KT_STEP_PROD: begin
          init_next[lane][0] = half;
          init_next[lane][1] = (IdxW'(lane) < in_tag.index) ? half - 1'b1 : half;
        end
        default: begin
          init_next[lane] = '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      a_op[lane][0] <= a_next[lane].i;
      b_op[lane][0] <= b_next[lane].i;
      a_op[lane][1] <= a_next[lane].q;
      b_op[lane][1] <= b_next[lane].q;
      a_op[lane][2] <= a_next[lane].q;
      b_op[lane][2] <= b_next[lane].i;
      a_op[lane][3] <= a_next[lane].i;
      b_op[lane][3] <= b_next[lane].q;
    end
    init_op  <= init_next;
    op_first <= in_first;
    op_last  <= in_last;
    op_conj  <= in_tag.step != KT_STEP_SUBST;
    op_tag   <= in_tag;
  end

  // STAGE 2 PARTIAL PRODUCTS
  // Each 26 x 26 product is formed from four 13 x 13 products of the halves of a and b, because
  // the carry chain of a 26 x 9 product nearly fills the slow-corner clock. Index 0 to 3 is
  // a.i b.i, a.q b.q, a.q b.i and a.i b.q.
  part_t [3:0] part[Lanes][4];
  init_t [1:0] init_part[Lanes];
  logic part_valid;
  logic part_first;
  logic part_last;
  logic part_conj;
  kt_chol_tag_t part_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
    end else begin
      part_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < 4; index++) begin
        part[lane][index] <= parts(a_op[lane][index], b_op[lane][index]);
      end
    end
    init_part  <= init_op;
    part_first <= op_first;
    part_last  <= op_last;
    part_conj  <= op_conj;
    part_tag   <= op_tag;
  end

  // STAGE 3 PRODUCTS
  prod_t prod[Lanes][4];
  init_t [1:0] init_prod[Lanes];
  logic prod_valid;
  logic prod_first;
  logic prod_last;
  logic prod_conj;
  kt_chol_tag_t prod_tag;

  // al bl and ah bh do not overlap and are joined without an adder
  function automatic prod_t product(input part_t [3:0] value);
    return {(ProdW - 2 * HalfOpW)'(value[3]), (2 * HalfOpW)'(value[0])} +
        (prod_t'(value[1]) <<< HalfOpW) + (prod_t'(value[2]) <<< HalfOpW);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int index = 0; index < 4; index++) begin
        prod[lane][index] <= product(part[lane][index]);
      end
    end
    init_prod  <= init_part;
    prod_first <= part_first;
    prod_last  <= part_last;
    prod_conj  <= part_conj;
    prod_tag   <= part_tag;
  end

  // STAGE 4 CARRY-SAVE ACCUMULATE
  // The sum is kept as sum and carry words, so that a step adds its terms without a carry chain
  // inside the loop. The term is a b for substitution and a conj(b) otherwise. A subtracted
  // product enters inverted, and its +1 takes the free bit 0 of the carry word.
  typedef logic [AccW-1:0] word_t;

  word_t [1:0] save_sum[Lanes];
  word_t [1:0] save_carry[Lanes];
  logic save_valid;
  logic save_last;
  kt_chol_tag_t save_tag;

  function automatic word_t majority(input word_t a, input word_t b, input word_t c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      save_valid <= 1'b0;
    end else begin
      save_valid <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part_index = 0; part_index < 2; part_index++) begin
          word_t sum_in;
          word_t carry_in;
          word_t first_term;
          word_t second_term;
          word_t sum1;
          word_t carry1;
          logic  subtract;

          sum_in = prod_first ? AccW'(init_prod[lane][part_index]) : save_sum[lane][part_index];
          carry_in = prod_first ? '0 : save_carry[lane][part_index];
          first_term = AccW'(prod[lane][2*part_index]);
          subtract = (part_index == 0) != prod_conj;
          second_term = AccW'(prod[lane][2*part_index+1]) ^ {AccW{subtract}};

          sum1 = sum_in ^ carry_in ^ first_term;
          carry1 = majority(sum_in, carry_in, first_term) << 1;
          save_sum[lane][part_index] <= sum1 ^ carry1 ^ second_term;
          save_carry[lane][part_index] <= (majority(
              sum1, carry1, second_term
          ) << 1) | word_t'(subtract);
        end
      end
    end
    save_last <= prod_valid && prod_last;
    if (prod_valid && prod_last) begin
      save_tag <= prod_tag;
    end
  end

  // STAGE 5 LOW HALF
  localparam int HalfW = AccW / 2;

  logic [HalfW:0] low_sum[Lanes][2];  // with its carry out
  logic [AccW-HalfW-1:0] high_sum[Lanes][2];
  logic [AccW-HalfW-1:0] high_carry[Lanes][2];
  logic low_valid;
  kt_chol_tag_t low_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_valid <= 1'b0;
    end else begin
      low_valid <= save_valid && save_last;
    end
  end

  always_ff @(posedge clk) begin
    if (save_valid && save_last) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int part_index = 0; part_index < 2; part_index++) begin
          low_sum[lane][part_index] <= (HalfW + 1)'(save_sum[lane][part_index][HalfW-1:0]) +
              (HalfW + 1)'(save_carry[lane][part_index][HalfW-1:0]);
          high_sum[lane][part_index] <= save_sum[lane][part_index][AccW-1:HalfW];
          high_carry[lane][part_index] <= save_carry[lane][part_index][AccW-1:HalfW];
        end
      end
      low_tag <= save_tag;
    end
  end

  // STAGE 6 HIGH HALF
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= low_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        out_acc[lane].i <= {high_sum[lane][0] + high_carry[lane][0] + (AccW - HalfW)'(low_sum[lane][0][HalfW]),
                            low_sum[lane][0][HalfW-1:0]};
        out_acc[lane].q <= {high_sum[lane][1] + high_carry[lane][1] + (AccW - HalfW)'(low_sum[lane][1][HalfW]),
                            low_sum[lane][1][HalfW-1:0]};
      end
      out_tag <= low_tag;
    end
  end

  // The substitution tail multiplies every lane by r 2^k. Each of its multipliers reads a copy
  // of its own, one per lane, component and half of the sum, and keep stops synthesis from
  // merging the copies.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_rk
    for (genvar copy = 0; copy < 4; copy++) begin : g_copy
      (* keep *) logic [RkW-1:0] rk_copy;

      always_ff @(posedge clk) begin
        if (low_valid) begin
          rk_copy <= low_tag.rk;
        end
      end

      assign out_rk[lane][copy] = rk_copy;
    end
  end

endmodule
