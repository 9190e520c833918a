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
    input logic                 load_valid,
    input logic     [ IdxW-1:0] load_row,
    input logic                 load_first,
    input logic     [      4:0] load_layers,
    input kt_cm18_t [Lanes-1:0] load_data,

    // CONTEXT STATE
    output logic spare_free,
    output logic starving,  // an idle context waits for the spare buffer
    output logic adopt_valid,
    output logic [CtxIdW-1:0] adopt_ctx,
    output logic [Contexts-1:0] ctx_done,
    output logic [Contexts-1:0] ctx_loaded,
    output logic [Contexts-1:0] ctx_failed,
    output logic [SxW-1:0] ctx_sx[Contexts],
    input logic accept_valid,
    input logic [CtxIdW-1:0] accept_ctx,
    input logic release_valid,
    input logic [CtxIdW-1:0] release_ctx,

    // X ROWS
    input  logic                    x_rd_en,
    input  logic     [CtxAddrW-1:0] x_rd_addr,
    output kt_cm18_t [   Lanes-1:0] x_rd_data
);

  localparam int Depth = Contexts << IdxW;
  localparam int AddrW = $clog2(Depth);
  localparam int SelW = (Contexts > 1) ? $clog2(Contexts) : 1;
  localparam int ContextSlots = 1 << SelW;
  localparam int Buffers = Contexts + 1;  // A' buffers, one of them for the next matrix
  localparam int BufW = $clog2(Buffers);
  localparam int ADepth = Buffers << IdxW;
  localparam int AAddrW = $clog2(ADepth);

  // {context, index} is below Depth, so the narrower RAM address keeps its value
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrW-1:0] ram_addr(input logic [CtxAddrW-1:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
    return AddrW'(addr);
  endfunction

  typedef enum logic [2:0] {
    KT_CTX_IDLE,
    KT_CTX_CHAIN,
    KT_CTX_DIAG,
    KT_CTX_PROD,
    KT_CTX_DONE
  } ctx_state_e;

  // A chained step reads the word of its predecessor last, at offset index - 1, so it may start a
  // fixed number of cycles after its predecessor started, whatever the lengths of the two steps.
  localparam int FactorHold = MacLatency + 1 + FactorLatency;
  localparam int SubstHold = MacLatency + 1 + SubstLatency;
  localparam int HoldW = $clog2(FactorHold + 2);
  localparam int FlightW = 3;
  localparam int CountW = IdxW + 1;

  // CONTEXT TABLE
  // The factorization chain (columns of L) and the substitution chain (rows of M) of a context
  // run side by side. Row i of M starts once the pivot of column i is known.
  ctx_state_e state[Contexts];
  logic [BufW-1:0] buffer[Contexts];  // A' buffer of the context
  logic [CountW-1:0] layers[Contexts];
  logic attempt[Contexts];  // second attempt, with loading
  logic failed[Contexts];
  logic [CountW-1:0] columns[Contexts];  // factor steps issued
  logic [CountW-1:0] pivots[Contexts];  // columns of L written, with their pivots
  logic [CountW-1:0] rows[Contexts];  // substitution steps issued
  logic [IdxW-1:0] index[Contexts];  // next row of P
  logic [HoldW-1:0] factor_hold[Contexts];  // cycles until the next factor step
  logic [HoldW-1:0] subst_hold[Contexts];  // cycles until the next row of M or the diagonal
  logic waiting[Contexts];  // diagonal or last row of P in a tail
  logic [FlightW-1:0] in_flight[Contexts];  // steps with an event still to come
  logic flush[Contexts];  // steps of a failed attempt still in tails
  logic x_full[Contexts];  // X of the previous matrix not yet sent
  logic [RkW-1:0] pivot_rk[Contexts][Lanes];
  logic [SxW-1:0] sx[Contexts];

  // Fields that a context index selects are read through a copy padded with zeros to a power of
  // two, so that an index past the last context reads zero in simulation and in the netlist.
  typedef struct packed {
    logic [BufW-1:0]           buffer;
    logic [CountW-1:0]         layers;
    logic                      attempt;
    logic [CountW-1:0]         columns;
    logic [CountW-1:0]         rows;
    logic [IdxW-1:0]           index;
    logic [Lanes-1:0][RkW-1:0] pivot_rk;
    logic [SxW-1:0]            sx;
  } context_view_t;

  context_view_t [ContextSlots-1:0] view;

  always_comb begin
    view = '0;
    for (int c = 0; c < Contexts; c++) begin
      view[c].buffer = buffer[c];
      view[c].layers = layers[c];
      view[c].attempt = attempt[c];
      view[c].columns = columns[c];
      view[c].rows = rows[c];
      view[c].index = index[c];
      for (int lane = 0; lane < Lanes; lane++) begin
        view[c].pivot_rk[lane] = pivot_rk[c][lane];
      end
      view[c].sx = sx[c];
    end
  end

  // tail events
  logic factor_done;
  logic [CtxIdW-1:0] factor_ctx;
  logic factor_fail;
  logic [IdxW-1:0] factor_index;
  logic [RkW-1:0] factor_rk;
  logic subst_done;
  logic [CtxIdW-1:0] subst_ctx;
  logic subst_fail;
  logic exp_valid;
  logic [CtxIdW-1:0] exp_ctx;
  logic [SxW-1:0] exp_sx;
  logic row_valid;
  logic [CtxIdW-1:0] row_ctx;
  logic row_last;

  // step grant
  logic grant_valid;
  logic [CtxIdW-1:0] grant_ctx;
  kt_chol_step_e grant_step;

  // NEXT MATRIX
  // The next matrix loads into the spare A' buffer. An idle context adopts it by swapping buffers
  // as soon as its first row is in, and factor step j waits for row j.
  logic spare_taken;
  logic [BufW-1:0] spare;
  logic [CountW-1:0] spare_layers;
  logic [BufW-1:0] load_buffer;
  logic [BufW-1:0] load_target;
  logic [CountW-1:0] buffer_rows[Buffers];  // rows of A' written
  logic adopt_found;
  logic [CtxIdW-1:0] adopt_pick;

  always_comb begin
    adopt_found = 1'b0;
    adopt_pick  = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (state[c] == KT_CTX_IDLE) begin
        adopt_found = 1'b1;
        adopt_pick  = CtxIdW'(c);
      end
    end
  end

  assign spare_free  = !spare_taken;
  assign starving    = !spare_taken && adopt_found;
  assign adopt_valid = spare_taken && adopt_found;
  assign adopt_ctx   = adopt_pick;
  assign load_target = load_first ? spare : load_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_taken <= 1'b0;
      spare <= BufW'(Contexts);
      load_buffer <= '0;
      for (int b = 0; b < Buffers; b++) begin
        buffer_rows[b] <= '0;
      end
    end else begin
      if (adopt_valid) begin
        spare_taken <= 1'b0;
        spare <= view[adopt_ctx[SelW-1:0]].buffer;
      end
      if (load_valid && load_first) begin
        spare_taken  <= 1'b1;
        spare_layers <= load_layers;
        load_buffer  <= spare;
      end
      if (load_valid) begin
        buffer_rows[load_target] <= load_first ? CountW'(1) : buffer_rows[load_target] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_status
    assign ctx_done[c]   = state[c] == KT_CTX_DONE && !x_full[c];
    assign ctx_loaded[c] = attempt[c];
    assign ctx_failed[c] = failed[c];
    assign ctx_sx[c]     = sx[c];
  end

  // CONTEXT STATE MACHINES
  // A failed pivot or an M entry out of range restarts the context once with loading. The steps
  // of the failed attempt still in the tails are flushed first and their events ignored, so that
  // they can neither fail the new attempt nor overwrite its column in the factorization tail.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        state[c]       <= KT_CTX_IDLE;
        buffer[c]      <= BufW'(c);
        layers[c]      <= '0;
        attempt[c]     <= 1'b0;
        failed[c]      <= 1'b0;
        columns[c]     <= '0;
        pivots[c]      <= '0;
        rows[c]        <= '0;
        index[c]       <= '0;
        factor_hold[c] <= '0;
        subst_hold[c]  <= '0;
        waiting[c]     <= 1'b0;
        in_flight[c]   <= '0;
        flush[c]       <= 1'b0;
        x_full[c]      <= 1'b0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        logic granted;
        logic own_factor;
        logic own_subst;
        logic own_exp;
        logic retry;
        logic adopted;
        logic [FlightW-1:0] flight_next;

        granted = grant_valid && grant_ctx == CtxIdW'(c);
        adopted = adopt_valid && adopt_ctx == CtxIdW'(c);
        own_factor = factor_done && factor_ctx == CtxIdW'(c);
        own_subst = subst_done && subst_ctx == CtxIdW'(c);
        own_exp = exp_valid && exp_ctx == CtxIdW'(c);
        retry = !flush[c] && ((own_factor && factor_fail) || (own_subst && subst_fail));
        flight_next = in_flight[c] + FlightW'(granted && grant_step != KT_STEP_PROD) -
            FlightW'(own_factor) - FlightW'(own_subst) - FlightW'(own_exp);
        in_flight[c] <= flight_next;

        // step issue
        if (factor_hold[c] != '0) begin
          factor_hold[c] <= factor_hold[c] - 1'b1;
        end
        if (subst_hold[c] != '0) begin
          subst_hold[c] <= subst_hold[c] - 1'b1;
        end
        if (granted) begin
          unique case (grant_step)
            KT_STEP_FACTOR: begin
              columns[c] <= columns[c] + 1'b1;
              factor_hold[c] <= HoldW'(FactorHold - 1) + HoldW'(columns[c] == '0);
            end
            KT_STEP_SUBST: begin
              rows[c] <= rows[c] + 1'b1;
              subst_hold[c] <= HoldW'(SubstHold - 1) + HoldW'(rows[c] == '0);
              if (rows[c] == layers[c] - 1'b1) begin
                state[c] <= KT_CTX_DIAG;
              end
            end
            KT_STEP_DIAG: begin
              waiting[c] <= 1'b1;
            end
            default: begin
              index[c]   <= index[c] + 1'b1;
              waiting[c] <= CountW'(index[c]) == layers[c] - 1'b1;
            end
          endcase
        end
        if (own_factor && !factor_fail && !flush[c]) begin
          pivots[c] <= pivots[c] + 1'b1;
        end

        // adoption of the next matrix
        if (adopted) begin
          state[c]   <= KT_CTX_CHAIN;
          buffer[c]  <= spare;
          layers[c]  <= spare_layers;
          attempt[c] <= 1'b0;
          failed[c]  <= 1'b0;
        end

        // retry and flush
        if (retry) begin
          flush[c] <= flight_next != '0;
          if (attempt[c]) begin
            failed[c] <= 1'b1;
            state[c]  <= KT_CTX_DONE;
          end else begin
            attempt[c] <= 1'b1;
            state[c]   <= KT_CTX_CHAIN;
          end
        end else if (flush[c] && flight_next == '0) begin
          flush[c] <= 1'b0;
        end
        if (retry || adopted) begin
          columns[c] <= '0;
          pivots[c]  <= '0;
          rows[c]    <= '0;
          index[c]   <= '0;
          factor_hold[c]  <= '0;
          subst_hold[c]  <= '0;
          waiting[c] <= 1'b0;
        end

        // explicit inverse
        if (own_exp && !flush[c]) begin
          waiting[c] <= 1'b0;
          state[c]   <= KT_CTX_PROD;
        end
        if (row_valid && row_ctx == CtxIdW'(c) && row_last) begin
          state[c] <= KT_CTX_DONE;
        end

        // hand-over
        if (accept_valid && accept_ctx == CtxIdW'(c)) begin
          state[c]  <= KT_CTX_IDLE;
          x_full[c] <= 1'b1;
        end
        if (release_valid && release_ctx == CtxIdW'(c)) begin
          x_full[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (factor_done && !factor_fail) begin
      pivot_rk[factor_ctx[SelW-1:0]][factor_index] <= factor_rk;
    end
    if (exp_valid) begin
      sx[exp_ctx[SelW-1:0]] <= exp_sx;
    end
  end

  // STEP ARBITER
  // Factor steps go first since they form the longest chain, then rows of M, the diagonal and
  // rows of P, which have no successor waiting on them. Within a class the context that adopted
  // its matrix first goes first, so that contexts finish one after the other and do not all
  // wait for the next matrix at the same time.
  typedef logic [2:0] urgency_t;

  urgency_t [Contexts-1:0] urgency;  // 0 for no step
  kt_chol_step_e want_step[Contexts];
  logic [Contexts-1:0] older[Contexts];  // older[c][d]: c adopted its matrix before d
  logic seq_busy;
  logic seq_ending;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      urgency[c]   = '0;
      want_step[c] = KT_STEP_PROD;
      if (!flush[c]) begin
        if (state[c] == KT_CTX_CHAIN && columns[c] != layers[c] &&
            columns[c] != buffer_rows[buffer[c]] && factor_hold[c] == '0) begin
          urgency[c]   = 3'd4;
          want_step[c] = KT_STEP_FACTOR;
        end else if (state[c] == KT_CTX_CHAIN && rows[c] != pivots[c] && subst_hold[c] == '0) begin
          urgency[c]   = 3'd3;
          want_step[c] = KT_STEP_SUBST;
        end else if (state[c] == KT_CTX_DIAG && !waiting[c] && subst_hold[c] == '0) begin
          urgency[c]   = 3'd2;
          want_step[c] = KT_STEP_DIAG;
        end else if (state[c] == KT_CTX_PROD && !waiting[c] && !x_full[c]) begin
          urgency[c]   = 3'd1;
          want_step[c] = KT_STEP_PROD;
        end
      end
    end
  end

  always_comb begin
    logic beaten;
    grant_valid = 1'b0;
    grant_ctx   = '0;
    grant_step  = KT_STEP_PROD;
    beaten      = 1'b0;
    if (!seq_busy || seq_ending) begin
      for (int c = 0; c < Contexts; c++) begin
        beaten = urgency[c] == '0;
        for (int d = 0; d < Contexts; d++) begin
          if (d != c && (urgency[d] > urgency[c] ||
                         (urgency[d] == urgency[c] && older[d][c]))) begin
            beaten = 1'b1;
          end
        end
        if (!beaten) begin
          grant_valid = 1'b1;
          grant_ctx   = CtxIdW'(c);
          grant_step  = want_step[c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        for (int d = 0; d < Contexts; d++) begin
          older[c][d] <= c < d;
        end
      end
    end else if (adopt_valid) begin
      for (int c = 0; c < Contexts; c++) begin
        older[c][adopt_ctx[SelW-1:0]] <= CtxIdW'(c) != adopt_ctx;
        older[adopt_ctx[SelW-1:0]][c] <= 1'b0;
      end
    end
  end

  // STEP SEQUENCER
  // Every step reads RAM word k for k from first to last. A step without terms
  // (column 0, row 0) still runs one cycle to carry the initial value.
  kt_chol_tag_t seq_tag;
  logic [AAddrW-1:0] seq_a_addr;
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
    logic [IdxW-1:0] grant_index;
    logic [IdxW-1:0] top;
    grant_tag.ctx = grant_ctx;
    grant_tag.layers = view[grant_ctx[SelW-1:0]].layers;
    grant_tag.loaded = view[grant_ctx[SelW-1:0]].attempt;
    grant_tag.sx = view[grant_ctx[SelW-1:0]].sx;
    grant_tag.step = grant_step;
    top = IdxW'(view[grant_ctx[SelW-1:0]].layers - 1'b1);
    unique case (grant_step)
      KT_STEP_FACTOR: grant_index = IdxW'(view[grant_ctx[SelW-1:0]].columns);
      KT_STEP_SUBST: grant_index = IdxW'(view[grant_ctx[SelW-1:0]].rows);
      KT_STEP_DIAG: grant_index = '0;
      default: grant_index = view[grant_ctx[SelW-1:0]].index;
    endcase
    grant_tag.index = grant_index;
    grant_tag.rk = view[grant_ctx[SelW-1:0]].pivot_rk[grant_index];

    unique case (grant_step)
      KT_STEP_DIAG: begin
        grant_k_first = '0;
        grant_k_last = top;
        grant_mac = 1'b1;
      end
      KT_STEP_PROD: begin
        grant_k_first = grant_index;
        grant_k_last = top;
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
      seq_a_addr <= {view[grant_ctx[SelW-1:0]].buffer, grant_tag.index};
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
      .DEPTH(ADepth)
  ) u_a_ram (
      .clk    (clk),
      .rd_en  (a_rd_en),
      .rd_addr(seq_a_addr),
      .rd_data(a_word),
      .wr_en  (load_valid),
      .wr_addr({load_target, load_row}),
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
  logic [Lanes-1:0][3:0][RkW-1:0] acc_rk;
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
      .out_rk   (acc_rk),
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
      .done_rk   (factor_rk)
  );

  kt_chol_subst u_subst (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (acc_valid && acc_tag.step == KT_STEP_SUBST),
      .in_tag    (acc_tag),
      .in_rk     (acc_rk),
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
