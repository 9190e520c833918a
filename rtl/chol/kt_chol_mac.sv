// Complex multiply-accumulate lanes shared by every step of a Cholesky core.
module kt_chol_mac
  import kt_pkg::*;
  import kt_chol_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic                     in_first,
    input  logic                     in_last,
    input  logic                     in_mac,     // term k is part of the sum
    input  kt_chol_tag_t             in_tag,
    input  kt_cm18_t     [Lanes-1:0] l_word,     // column k of L
    input  kt_cm26_t     [Lanes-1:0] m_word,     // row k of M
    input  kt_cm18_t     [Lanes-1:0] a_word,     // row j of A'
    output logic                     out_valid,
    output kt_chol_tag_t             out_tag,
    output kt_cacc_t     [Lanes-1:0] out_acc
);

  localparam int ProdW = 2 * MW;
  localparam int TermW = ProdW + 1;
  localparam int InitW = KtMantW + 18;
  localparam int LoadShift = 17;

  // named signed element types keep array selects signed
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [InitW-1:0] init_t;

  function automatic kt_cm26_t widen(input kt_cm18_t value);
    kt_cm26_t wide;
    wide.i = MW'(value.i);
    wide.q = MW'(value.q);
    return wide;
  endfunction

  // STAGE 1 OPERANDS
  kt_cm26_t [Lanes-1:0] a_next;
  kt_cm26_t [Lanes-1:0] b_next;
  init_t [1:0] init_next[Lanes];

  kt_cm26_t [Lanes-1:0] a_op;
  kt_cm26_t [Lanes-1:0] b_op;
  init_t [1:0] init_op[Lanes];
  logic op_valid;
  logic op_first;
  logic op_last;
  logic op_mac;
  kt_chol_tag_t op_tag;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      unique case (in_tag.step)
        KT_STEP_FACTOR: begin
          a_next[lane] = widen(l_word[lane]);
          b_next[lane] = widen(l_word[in_tag.index]);
        end
        KT_STEP_SUBST: begin
          a_next[lane] = m_word[lane];
          b_next[lane] = widen(l_word[in_tag.index]);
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

      // conj(A'_ji) 2^17, plus the loading on the diagonal
      init_next[lane] = '0;
      if (in_tag.step == KT_STEP_FACTOR) begin
        init_next[lane][0] = InitW'(a_word[lane].i) <<< LoadShift;
        init_next[lane][1] = -(InitW'(a_word[lane].q) <<< LoadShift);
        if (in_tag.loaded && (IdxW'(lane) == in_tag.index)) begin
          init_next[lane][0] = init_next[lane][0] + (InitW'(KtLoading) <<< LoadShift);
        end
      end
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
    a_op <= a_next;
    b_op <= b_next;
    init_op <= init_next;
    op_first <= in_first;
    op_last <= in_last;
    op_mac <= in_mac;
    op_tag <= in_tag;
  end

  // STAGE 2 PRODUCTS
  prod_t [3:0] prod[Lanes];
  init_t [1:0] init_prod[Lanes];
  logic prod_valid;
  logic prod_first;
  logic prod_last;
  logic prod_mac;
  logic prod_conj;
  logic prod_negate;
  kt_chol_tag_t prod_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      prod[lane][0] <= a_op[lane].i * b_op[lane].i;
      prod[lane][1] <= a_op[lane].q * b_op[lane].q;
      prod[lane][2] <= a_op[lane].q * b_op[lane].i;
      prod[lane][3] <= a_op[lane].i * b_op[lane].q;
    end
    init_prod <= init_op;
    prod_first <= op_first;
    prod_last <= op_last;
    prod_mac <= op_mac;
    prod_conj <= op_tag.step != KT_STEP_SUBST;
    prod_negate <= op_tag.step == KT_STEP_FACTOR;
    prod_tag <= op_tag;
  end

  // STAGE 3 COMPLEX TERM
  // a b for substitution, a conj(b) otherwise, negated for the factorization
  term_t [1:0] term[Lanes];
  init_t [1:0] init_term[Lanes];
  logic term_valid;
  logic term_first;
  logic term_last;
  kt_chol_tag_t term_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      term_t real_part;
      term_t imag_part;
      if (prod_conj) begin
        real_part = TermW'(prod[lane][0]) + TermW'(prod[lane][1]);
        imag_part = TermW'(prod[lane][2]) - TermW'(prod[lane][3]);
      end else begin
        real_part = TermW'(prod[lane][0]) - TermW'(prod[lane][1]);
        imag_part = TermW'(prod[lane][2]) + TermW'(prod[lane][3]);
      end
      if (!prod_mac) begin
        term[lane] <= '0;
      end else if (prod_negate) begin
        term[lane][0] <= -real_part;
        term[lane][1] <= -imag_part;
      end else begin
        term[lane][0] <= real_part;
        term[lane][1] <= imag_part;
      end
    end
    init_term  <= init_prod;
    term_first <= prod_first;
    term_last  <= prod_last;
    term_tag   <= prod_tag;
  end

  // STAGE 4 ACCUMULATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= term_valid && term_last;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (term_first) begin
          out_acc[lane].i <= AccW'(init_term[lane][0]) + AccW'(term[lane][0]);
          out_acc[lane].q <= AccW'(init_term[lane][1]) + AccW'(term[lane][1]);
        end else begin
          out_acc[lane].i <= out_acc[lane].i + AccW'(term[lane][0]);
          out_acc[lane].q <= out_acc[lane].q + AccW'(term[lane][1]);
        end
      end
    end
    if (term_valid && term_last) begin
      out_tag <= term_tag;
    end
  end

endmodule
