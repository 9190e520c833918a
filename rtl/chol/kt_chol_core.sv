// One Cholesky core: step sequencing of several matrices over one set of lanes.
module kt_chol_core
  import kt_pkg::*;
  import kt_chol_pkg::*;
#(
    parameter int Contexts = 2
) (
    input logic clk,
    input logic rst_n,

    // A' ROWS
    input logic                  load_valid,
    input logic     [CtxIdW-1:0] load_ctx,
    input logic     [  IdxW-1:0] load_row,
    input logic                  load_first,
    input logic                  load_last,
    input logic     [       4:0] load_layers,
    input kt_cm18_t [ Lanes-1:0] load_data,

    // CONTEXT STATE
    output logic [Contexts-1:0] ctx_idle,
    output logic [Contexts-1:0] ctx_done,
    output logic [Contexts-1:0] ctx_loaded,
    output logic [Contexts-1:0] ctx_failed,
    output logic [     SxW-1:0] ctx_sx       [Contexts],
    input  logic                release_valid,
    input  logic [  CtxIdW-1:0] release_ctx,

    // X ROWS
    input  logic                    x_rd_en,
    input  logic     [CtxAddrW-1:0] x_rd_addr,
    output kt_cm18_t [   Lanes-1:0] x_rd_data
);

  localparam int Depth = Contexts << IdxW;
  localparam int AddrW = $clog2(Depth);
  localparam int SelW = (Contexts > 1) ? $clog2(Contexts) : 1;

  // {context, index} is below Depth, so the narrower RAM address keeps its value
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrW-1:0] ram_addr(input logic [CtxAddrW-1:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
    return AddrW'(addr);
  endfunction

  typedef enum logic [2:0] {
    KT_CTX_IDLE,
    KT_CTX_LOAD,
    KT_CTX_FACTOR,
    KT_CTX_SUBST,
    KT_CTX_DIAG,
    KT_CTX_PROD,
    KT_CTX_DONE
  } ctx_state_e;

  // CONTEXT TABLE
  ctx_state_e              state        [Contexts];
  logic       [  IdxW-1:0] index        [Contexts];
  logic       [       4:0] layers       [Contexts];
  logic                    attempt      [Contexts];  // second attempt, with loading
  logic                    failed       [Contexts];
  logic                    waiting      [Contexts];  // a step of the context is in a tail
  logic       [    RW-1:0] pivot_r      [Contexts]                                        [Lanes];
  logic       [    KW-1:0] pivot_k      [Contexts]                                        [Lanes];
  logic       [   SxW-1:0] sx           [Contexts];

  // tail events
  logic                    factor_done;
  logic       [CtxIdW-1:0] factor_ctx;
  logic                    factor_fail;
  logic       [  IdxW-1:0] factor_index;
  logic       [    RW-1:0] factor_r;
  logic       [    KW-1:0] factor_k;
  logic                    subst_done;
  logic       [CtxIdW-1:0] subst_ctx;
  logic                    subst_fail;
  logic                    exp_valid;
  logic       [CtxIdW-1:0] exp_ctx;
  logic       [   SxW-1:0] exp_sx;
  logic                    row_valid;
  logic       [CtxIdW-1:0] row_ctx;
  logic                    row_last;

  // step grant
  logic                    grant_valid;
  logic       [CtxIdW-1:0] grant_ctx;

  for (genvar c = 0; c < Contexts; c++) begin : g_status
    assign ctx_idle[c]   = state[c] == KT_CTX_IDLE;
    assign ctx_done[c]   = state[c] == KT_CTX_DONE;
    assign ctx_loaded[c] = attempt[c];
    assign ctx_failed[c] = failed[c];
    assign ctx_sx[c]     = sx[c];
  end

  // CONTEXT STATE MACHINES
  // A failed pivot or an M entry out of range restarts the context once with loading.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        state[c]   <= KT_CTX_IDLE;
        index[c]   <= '0;
        layers[c]  <= '0;
        attempt[c] <= 1'b0;
        failed[c]  <= 1'b0;
        waiting[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        logic retry;
        retry = (factor_done && factor_ctx == CtxIdW'(c) && factor_fail) ||
            (subst_done && subst_ctx == CtxIdW'(c) && subst_fail);

        if (load_valid && load_ctx == CtxIdW'(c) && load_first) begin
          state[c]   <= KT_CTX_LOAD;
          layers[c]  <= load_layers;
          attempt[c] <= 1'b0;
          failed[c]  <= 1'b0;
          waiting[c] <= 1'b0;
          index[c]   <= '0;
        end
        if (load_valid && load_ctx == CtxIdW'(c) && load_last) begin
          state[c] <= KT_CTX_FACTOR;
        end

        if (grant_valid && grant_ctx == CtxIdW'(c)) begin
          if (state[c] == KT_CTX_PROD) begin
            index[c]   <= index[c] + 1'b1;
            waiting[c] <= 5'(index[c]) == layers[c] - 5'd1;
          end else begin
            waiting[c] <= 1'b1;
          end
        end

        if (retry) begin
          waiting[c] <= 1'b0;
          index[c]   <= '0;
          if (attempt[c]) begin
            failed[c] <= 1'b1;
            state[c]  <= KT_CTX_DONE;
          end else begin
            attempt[c] <= 1'b1;
            state[c]   <= KT_CTX_FACTOR;
          end
        end else if ((factor_done && factor_ctx == CtxIdW'(c)) ||
                     (subst_done && subst_ctx == CtxIdW'(c))) begin
          waiting[c] <= 1'b0;
          if (5'(index[c]) == layers[c] - 5'd1) begin
            index[c] <= '0;
            state[c] <= (state[c] == KT_CTX_FACTOR) ? KT_CTX_SUBST : KT_CTX_DIAG;
          end else begin
            index[c] <= index[c] + 1'b1;
          end
        end

        if (exp_valid && exp_ctx == CtxIdW'(c)) begin
          waiting[c] <= 1'b0;
          index[c]   <= '0;
          state[c]   <= KT_CTX_PROD;
        end

        if (row_valid && row_ctx == CtxIdW'(c) && row_last) begin
          state[c] <= KT_CTX_DONE;
        end

        if (release_valid && release_ctx == CtxIdW'(c)) begin
          state[c] <= KT_CTX_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (factor_done && !factor_fail) begin
      pivot_r[factor_ctx[SelW-1:0]][factor_index] <= factor_r;
      pivot_k[factor_ctx[SelW-1:0]][factor_index] <= factor_k;
    end
    if (exp_valid) begin
      sx[exp_ctx[SelW-1:0]] <= exp_sx;
    end
  end

  // STEP ARBITER
  // Round robin over contexts with a step to run, so one context's tail latency is covered by
  // the steps of the others.
  logic [Contexts-1:0] want;
  logic [CtxIdW-1:0] last_grant;
  logic seq_busy;
  logic seq_ending;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      want[c] = !waiting[c] && (state[c] == KT_CTX_FACTOR || state[c] == KT_CTX_SUBST ||
                                state[c] == KT_CTX_DIAG || state[c] == KT_CTX_PROD);
    end
  end

  always_comb begin
    int candidate;
    grant_valid = 1'b0;
    grant_ctx   = '0;
    candidate   = 0;
    if (!seq_busy || seq_ending) begin
      for (int offset = Contexts; offset >= 1; offset--) begin
        candidate = int'(last_grant) + offset;
        if (candidate >= Contexts) begin
          candidate = candidate - Contexts;
        end
        if (want[candidate]) begin
          grant_valid = 1'b1;
          grant_ctx   = CtxIdW'(candidate);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= '0;
    end else if (grant_valid) begin
      last_grant <= grant_ctx;
    end
  end

  // STEP SEQUENCER
  // Every step reads RAM word k for k from first to last. A step without terms
  // (column 0, row 0) still runs one cycle to carry the initial value.
  kt_chol_tag_t seq_tag;
  logic [IdxW-1:0] seq_k;
  logic [IdxW-1:0] seq_k_last;
  logic seq_first;
  logic seq_mac;
  kt_chol_tag_t grant_tag;
  logic [IdxW-1:0] grant_k_first;
  logic [IdxW-1:0] grant_k_last;
  logic grant_mac;

  assign seq_ending = seq_busy && (seq_k == seq_k_last);

  always_comb begin
    ctx_state_e grant_state;
    logic [IdxW-1:0] grant_index;
    logic [4:0] grant_layers;
    grant_state = state[grant_ctx[SelW-1:0]];
    grant_index = index[grant_ctx[SelW-1:0]];
    grant_layers = layers[grant_ctx[SelW-1:0]];

    grant_tag.ctx = grant_ctx;
    grant_tag.index = grant_index;
    grant_tag.layers = grant_layers;
    grant_tag.loaded = attempt[grant_ctx[SelW-1:0]];
    grant_tag.r = pivot_r[grant_ctx[SelW-1:0]][grant_index];
    grant_tag.k = pivot_k[grant_ctx[SelW-1:0]][grant_index];
    grant_tag.sx = sx[grant_ctx[SelW-1:0]];
    unique case (grant_state)
      KT_CTX_SUBST: grant_tag.step = KT_STEP_SUBST;
      KT_CTX_DIAG: grant_tag.step = KT_STEP_DIAG;
      KT_CTX_PROD: grant_tag.step = KT_STEP_PROD;
      default: grant_tag.step = KT_STEP_FACTOR;
    endcase

    unique case (grant_state)
      KT_CTX_DIAG: begin
        grant_k_first = '0;
        grant_k_last = IdxW'(grant_layers - 5'd1);
        grant_mac = 1'b1;
      end
      KT_CTX_PROD: begin
        grant_k_first = grant_index;
        grant_k_last = IdxW'(grant_layers - 5'd1);
        grant_mac = 1'b1;
      end
      default: begin
        grant_k_first = '0;
        grant_k_last = (grant_index == '0) ? '0 : grant_index - 1'b1;
        grant_mac = grant_index != '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_busy <= 1'b0;
    end else if (grant_valid) begin
      seq_busy <= 1'b1;
    end else if (seq_ending) begin
      seq_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      seq_tag <= grant_tag;
      seq_k <= grant_k_first;
      seq_k_last <= grant_k_last;
      seq_mac <= grant_mac;
      seq_first <= 1'b1;
    end else if (seq_busy) begin
      seq_k <= seq_k + 1'b1;
      seq_first <= 1'b0;
    end
  end

  // WORKING RAMS
  // Word k of the L RAM is column k of L, word k of the M RAM is row k of M, both per lane.
  logic l_wr_en;
  logic [CtxAddrW-1:0] l_wr_addr;
  kt_cm18_t [Lanes-1:0] l_wr_data;
  logic m_wr_en;
  logic [CtxAddrW-1:0] m_wr_addr;
  kt_cm26_t [Lanes-1:0] m_wr_data;
  logic x_wr_en;
  logic [CtxAddrW-1:0] x_wr_addr;
  kt_cm18_t [Lanes-1:0] x_wr_data;
  kt_cm18_t [Lanes-1:0] l_word;
  kt_cm26_t [Lanes-1:0] m_word;
  kt_cm18_t [Lanes-1:0] a_word;
  logic [CtxAddrW-1:0] seq_addr;
  logic a_rd_en;
  logic l_rd_en;
  logic m_rd_en;

  assign seq_addr = {seq_tag.ctx, seq_k};
  assign a_rd_en  = seq_busy && seq_first && seq_tag.step == KT_STEP_FACTOR;
  assign l_rd_en  = seq_busy && (seq_tag.step == KT_STEP_FACTOR || seq_tag.step == KT_STEP_SUBST);
  assign m_rd_en  = seq_busy && seq_tag.step != KT_STEP_FACTOR;

  kt_ram_1r1w #(
      .WIDTH($bits(kt_cm18_t) * Lanes),
      .DEPTH(Depth)
  ) u_a_ram (
      .clk    (clk),
      .rd_en  (a_rd_en),
      .rd_addr(ram_addr({seq_tag.ctx, seq_tag.index})),
      .rd_data(a_word),
      .wr_en  (load_valid),
      .wr_addr(ram_addr({load_ctx, load_row})),
      .wr_data(load_data)
  );

  kt_ram_1r1w #(
      .WIDTH($bits(kt_cm18_t) * Lanes),
      .DEPTH(Depth)
  ) u_l_ram (
      .clk    (clk),
      .rd_en  (l_rd_en),
      .rd_addr(ram_addr(seq_addr)),
      .rd_data(l_word),
      .wr_en  (l_wr_en),
      .wr_addr(ram_addr(l_wr_addr)),
      .wr_data(l_wr_data)
  );

  kt_ram_1r1w #(
      .WIDTH($bits(kt_cm26_t) * Lanes),
      .DEPTH(Depth)
  ) u_m_ram (
      .clk    (clk),
      .rd_en  (m_rd_en),
      .rd_addr(ram_addr(seq_addr)),
      .rd_data(m_word),
      .wr_en  (m_wr_en),
      .wr_addr(ram_addr(m_wr_addr)),
      .wr_data(m_wr_data)
  );

  kt_ram_1r1w #(
      .WIDTH($bits(kt_cm18_t) * Lanes),
      .DEPTH(Depth)
  ) u_x_ram (
      .clk    (clk),
      .rd_en  (x_rd_en),
      .rd_addr(ram_addr(x_rd_addr)),
      .rd_data(x_rd_data),
      .wr_en  (x_wr_en),
      .wr_addr(ram_addr(x_wr_addr)),
      .wr_data(x_wr_data)
  );

  // LANES
  logic issue_valid;
  logic issue_first;
  logic issue_last;
  logic issue_mac;
  kt_chol_tag_t issue_tag;
  logic acc_valid;
  kt_chol_tag_t acc_tag;
  kt_cacc_t [Lanes-1:0] acc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= seq_busy;
    end
  end

  always_ff @(posedge clk) begin
    issue_first <= seq_first;
    issue_last  <= seq_ending;
    issue_mac   <= seq_mac;
    issue_tag   <= seq_tag;
  end

  kt_chol_mac u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid),
      .in_first (issue_first),
      .in_last  (issue_last),
      .in_mac   (issue_mac),
      .in_tag   (issue_tag),
      .l_word   (l_word),
      .m_word   (m_word),
      .a_word   (a_word),
      .out_valid(acc_valid),
      .out_tag  (acc_tag),
      .out_acc  (acc)
  );

  // STEP TAILS
  kt_chol_factor #(
      .Contexts(Contexts)
  ) u_factor (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (acc_valid && acc_tag.step == KT_STEP_FACTOR),
      .in_tag    (acc_tag),
      .in_acc    (acc),
      .l_wr_en   (l_wr_en),
      .l_wr_addr (l_wr_addr),
      .l_wr_data (l_wr_data),
      .done_valid(factor_done),
      .done_ctx  (factor_ctx),
      .done_fail (factor_fail),
      .done_index(factor_index),
      .done_r    (factor_r),
      .done_k    (factor_k)
  );

  kt_chol_subst u_subst (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (acc_valid && acc_tag.step == KT_STEP_SUBST),
      .in_tag    (acc_tag),
      .in_acc    (acc),
      .m_wr_en   (m_wr_en),
      .m_wr_addr (m_wr_addr),
      .m_wr_data (m_wr_data),
      .done_valid(subst_done),
      .done_ctx  (subst_ctx),
      .done_fail (subst_fail)
  );

  kt_chol_round u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (acc_valid),
      .in_tag   (acc_tag),
      .in_acc   (acc),
      .exp_valid(exp_valid),
      .exp_ctx  (exp_ctx),
      .exp_sx   (exp_sx),
      .x_wr_en  (x_wr_en),
      .x_wr_addr(x_wr_addr),
      .x_wr_data(x_wr_data),
      .row_valid(row_valid),
      .row_ctx  (row_ctx),
      .row_last (row_last)
  );

endmodule
