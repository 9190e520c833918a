// Window banks and the sharing of the window and inverse-store read ports.
module kt_sched_ports
  import kt_sched_pkg::*;
#(
    parameter  int WindowWords = 1856,
    parameter  int StoreW      = 8,
    localparam int WordW       = $clog2(WindowWords)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    win_wr_en,
    input  logic    [    WordW-1:0] win_wr_addr,
    input  kt_sched_half_t          win_wr_data,
    input  logic                    feed_want_window,
    input  logic    [    WordW-1:0] feed_window_addr,
    input  logic                    chol_want_window,
    input  logic    [    WordW-1:0] chol_window_addr,
    input  logic                    step_want_window,
    input  logic    [    WordW-1:0] step_window_addr,
    output logic                    feed_window_grant,
    output logic                    chol_window_grant,
    output logic                    step_window_grant,
    output kt_sched_half_t          feed_window_data,
    output kt_sched_half_t          chol_window_data,
    output kt_sched_half_t          step_window_data,
    input  logic                    feed_want_store,
    input  logic    [   StoreW-1:0] feed_store_addr,
    input  logic                    step_want_store,
    input  logic    [   StoreW-1:0] step_store_addr,
    output logic                    feed_store_grant,
    output logic                    step_store_grant,
    output logic                    store_rd_en,
    output logic    [   StoreW-1:0] store_rd_addr
);

  localparam int Readers = 3;
  localparam int BankWords = WindowWords / 2;
  localparam int BankW = $clog2(BankWords);

  if (WindowWords % 2 != 0) begin : g_even_check
    $error("kt_sched_ports: the window must have an even number of words");
  end

  // WINDOW BANKS
  // Even and odd words sit in two banks, so two readers whose next words differ in parity read
  // in the same cycle. Every reader walks its words in order, so they soon fall into step.
  // Each bank is padded to a power of two, so that no address of BankW bits can select a macro
  // row past the last one. The padding is never written or read.
  logic [1:0] bank_rd_en;
  logic [BankW-1:0] bank_rd_addr[2];
  kt_sched_half_t bank_rd_data[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    kt_ram_1r1w #(
        .WIDTH(KtSchedHalfW),
        .DEPTH(1 << BankW)
    ) u_bank (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b]),
        .wr_en  (win_wr_en && win_wr_addr[0] == 1'(b)),
        .wr_addr(BankW'(win_wr_addr >> 1)),
        .wr_data(win_wr_data)
    );
  end

  // WINDOW GRANTS
  // Readers in turn order (feed, Cholesky, step, rotating) each take their bank if it is still
  // free this cycle. The order is matched against every reader by a constant, so that no read
  // of the reader list takes a variable index.
  logic [Readers-1:0] want;
  logic [WordW-1:0] addr[Readers];
  logic [Readers-1:0] grant;
  logic [1:0] turn;

  assign want = {step_want_window, chol_want_window, feed_want_window};
  assign addr[0] = feed_window_addr;
  assign addr[1] = chol_window_addr;
  assign addr[2] = step_window_addr;

  // reader in a position of the order, turn 3 as turn 0
  function automatic logic [1:0] reader_at(input logic [1:0] first, input logic [1:0] position);
    logic [2:0] sum;
    sum = 3'((first == 2'd3) ? 2'd0 : first) + 3'(position);
    return 2'((sum >= 3'(Readers)) ? sum - 3'(Readers) : sum);
  endfunction

  always_comb begin
    logic [1:0] bank_taken;
    bank_taken = '0;
    grant = '0;
    for (int b = 0; b < 2; b++) begin
      bank_rd_addr[b] = '0;
    end
    for (int position = 0; position < Readers; position++) begin
      for (int reader = 0; reader < Readers; reader++) begin
        if (reader_at(turn, 2'(position)) == 2'(reader) && want[reader] &&
            !bank_taken[addr[reader][0]]) begin
          grant[reader] = 1'b1;
          bank_taken[addr[reader][0]] = 1'b1;
          bank_rd_addr[addr[reader][0]] = BankW'(addr[reader] >> 1);
        end
      end
    end
    bank_rd_en = bank_taken;
  end

  assign feed_window_grant = grant[0];
  assign chol_window_grant = grant[1];
  assign step_window_grant = grant[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (grant != '0) begin
      turn <= (turn == 2'd2) ? 2'd0 : turn + 2'd1;
    end
  end

  // Each reader takes the data of the bank it was granted in the cycle before.
  logic [Readers-1:0] data_bank;

  always_ff @(posedge clk) begin
    for (int r = 0; r < Readers; r++) begin
      if (grant[r]) begin
        data_bank[r] <= addr[r][0];
      end
    end
  end

  assign feed_window_data = bank_rd_data[data_bank[0]];
  assign chol_window_data = bank_rd_data[data_bank[1]];
  assign step_window_data = bank_rd_data[data_bank[2]];

  // STORE
  logic prefer_step;

  assign feed_store_grant = feed_want_store && (!prefer_step || !step_want_store);
  assign step_store_grant = step_want_store && !feed_store_grant;
  assign store_rd_en = feed_store_grant || step_store_grant;
  assign store_rd_addr = feed_store_grant ? feed_store_addr : step_store_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_step <= 1'b0;
    end else if (feed_want_store && step_want_store) begin
      prefer_step <= !prefer_step;
    end
  end

endmodule
