// Assertions and cover points for kt_gram, attached by bind.
module kt_gram_chk
  import kt_pkg::*;
  import kt_gram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SUBCARRIER INPUT
    input logic                          sc_valid,
    input logic                          sc_ready,
    input logic                          sc_last,
    input logic         [KtAntPairW-1:0] sc_pair,
    input kt_sc_flags_t                  sc_flags,
    input logic         [           1:0] sc_size,

    // ROW OUTPUT
    input logic                            mat_valid,
    input logic                            mat_ready,
    input logic                            mat_is_mf,
    input logic          [   KtLayerW-1:0] mat_row,
    input logic                            mat_last,
    input kt_cm18_t      [KtMaxLayers-1:0] mat_data,
    input kt_gram_info_t                   mat_info,

    // BANKS
    input logic                 start,
    input logic                 issue_end,
    input logic [GramBanks-1:0] bank_busy,
    input logic [          1:0] bank_tail,
    input logic [GramBanks-1:0] bank_take,
    input logic [GramBanks-1:0] bank_release,
    input logic                 queue_push,
    input logic                 queue_ready,

    // RESULT STORE WRITE
    input logic                                                 store_en,
    input logic        [GramStoreParts-1:0][GramStoreAddrW-1:0] store_addr,
    // only the bank, kind and line of the token set the address
    /* verilator lint_off UNUSEDSIGNAL */
    input gram_token_t                                          sum_token,
    /* verilator lint_on UNUSEDSIGNAL */

    // RESULT STORE READ
    input logic                                          read_en,
    input logic [GramStoreParts-1:0][GramStoreAddrW-1:0] read_addr,
    input logic [               1:0]                     read_bank,
    input logic [     GramLineW-1:0]                     read_line
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  // INPUT ORDER
  logic sc_accept;
  logic [KtAntPairW-1:0] next_pair;
  logic in_subcarrier;
  kt_sc_flags_t first_flags;
  logic [KtAntPairW-1:0] last_pair;

  assign sc_accept = sc_valid && sc_ready;
  assign last_pair = KtAntPairW'((7'd8 << sc_size) - 7'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pair <= '0;
      in_subcarrier <= 1'b0;
    end else if (sc_accept) begin
      next_pair <= sc_last ? '0 : next_pair + 1'b1;
      in_subcarrier <= !sc_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sc_accept && !in_subcarrier) begin
      first_flags <= sc_flags;
    end
  end

  a_sc_pair_order :
  assert property (sc_accept |-> sc_pair == next_pair);

  a_sc_last_pair :
  assert property (sc_accept |-> sc_last == (sc_pair == last_pair));

  a_sc_flags_stable :
  assert property (sc_accept && in_subcarrier |-> sc_flags == first_flags);

  a_sc_held :
  assert property (sc_valid && !sc_ready |=> sc_valid && $stable({sc_pair, sc_last, sc_flags}));

  // OUTPUT ORDER
  logic mat_pop;
  logic mat_started;
  logic next_is_mf;
  logic [KtLayerW-1:0] next_row;
  kt_gram_info_t first_info;

  assign mat_pop = mat_valid && mat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mat_started <= 1'b0;
      next_is_mf <= 1'b0;
      next_row <= '0;
    end else if (mat_pop) begin
      mat_started <= !mat_last;
      if (mat_last) begin
        next_is_mf <= 1'b0;
        next_row   <= '0;
      end else if (!mat_is_mf && 5'(mat_row) + 5'd1 == mat_info.flags.layers) begin
        next_is_mf <= 1'b1;
        next_row   <= '0;
      end else begin
        next_row <= mat_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mat_pop && !mat_started) begin
      first_info <= mat_info;
    end
  end

  a_mat_row_order :
  assert property (mat_pop |-> mat_is_mf == next_is_mf && mat_row == next_row);

  a_mat_last_row :
  assert property (mat_pop |-> mat_last == (mat_is_mf && mat_row == KtLayerW'(KtSymbols - 1)));

  a_mat_info_stable :
  assert property (mat_pop && mat_started |-> mat_info == first_info);

  a_mat_held :
  assert property (mat_valid && !mat_ready |=> mat_valid && $stable(
      {mat_is_mf, mat_row, mat_last, mat_data, mat_info}
  ));

  a_mat_known :
  assert property (mat_valid |-> !$isunknown({mat_is_mf, mat_row, mat_last, mat_data, mat_info}));

  // BANKS
  // Reads by a bank index see padding past the third bank.
  a_bank_index_range :
  assert property (bank_tail < 2'(GramBanks) && (!read_en || read_bank < 2'(GramBanks)) &&
                   (!sum_token.valid || sum_token.bank < 2'(GramBanks)));

  a_start_free_bank :
  assert property (start |-> !bank_busy[bank_tail]);

  a_release_held_bank :
  assert property (bank_release != '0 |-> (bank_release & ~bank_busy) == '0);

  // Each result bank is read out once per subcarrier.
  logic [GramBanks-1:0] bank_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_taken <= '0;
    end else begin
      bank_taken <= (bank_taken | bank_take) & ~bank_release;
    end
  end

  a_take_once :
  assert property ((bank_take & bank_taken) == '0);

  a_take_held_bank :
  assert property ((bank_take & ~bank_busy) == '0);

  a_queue_room :
  assert property (queue_push |-> queue_ready);

  // STORE ADDRESS COPIES
  // Each part's address, formed a cycle early, is the line of the token it writes.
  logic [GramStoreAddrW-1:0] token_addr;

  assign token_addr = GramStoreAddrW'(sum_token.bank * GramLines)
      + GramStoreAddrW'((sum_token.kind == GRAM_MF) ? 5'(GramMfLine) + 5'(sum_token.line)
                                                   : 5'(sum_token.line));

  a_store_addr_copies :
  assert property (store_en |-> store_addr == {GramStoreParts{token_addr}});

  a_read_addr_copies :
  assert property (read_en |-> read_addr == {GramStoreParts{
      GramStoreAddrW'(read_bank * GramLines) + GramStoreAddrW'(read_line)}});

  // COVERAGE
  c_back_to_back :
  cover property (issue_end && start);

  c_all_banks_busy :
  cover property (bank_busy == '1);

  c_output_stall :
  cover property (mat_valid && !mat_ready);

  c_input_stall :
  cover property (sc_valid && !sc_ready);

endmodule
