// Assertions for kt_sme_step_bank, attached by bind.
module kt_sme_step_bank_chk
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    parameter int WRITES = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [   WRITES-1:0]                    write,
    input logic [   WRITES-1:0][KtLayerW-1:0]      write_row,
    input logic                                    read,
    input logic                                    read_split,
    input logic [StepLanes-1:0]                    read_ok,
    input logic [StepLanes-1:0][KtLayerW-1:0]      read_row
);

  // Reset as sampled at the last edge. A reset of one edge is released by that edge, before its
  // attempts start, so this flop keeps those attempts disabled.
  logic reset_edge;

  always_ff @(posedge clk) reset_edge <= !rst_n;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || reset_edge);

  function automatic logic [2:0] bank_of(logic [2:0] row_low, logic half);
    return {row_low[2] ^ half, row_low[1:0]};
  endfunction

  // BANK CONFLICTS
  // Every bank serves one half row per cycle on each port: lanes that meet
  // in a bank read the same row, and no two rows written together share one.
  logic read_conflict;
  logic write_conflict;

  always_comb begin
    read_conflict = 1'b0;
    for (int l = 0; l < StepLanes; l++) begin
      for (int m = 0; m < StepLanes; m++) begin
        for (int h = 0; h < 2; h++) begin
          for (int g = 0; g < 2; g++) begin
            if (read_ok[l] && read_ok[m] && (h == 0 || !read_split) && (g == 0 || !read_split)
                && bank_of(read_row[l][2:0], 1'(h)) == bank_of(read_row[m][2:0], 1'(g))
                && (read_row[l] != read_row[m] || h != g)) begin
              read_conflict = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    write_conflict = 1'b0;
    for (int v = 0; v < WRITES; v++) begin
      for (int w = 0; w < WRITES; w++) begin
        for (int h = 0; h < 2; h++) begin
          for (int g = 0; g < 2; g++) begin
            if (write[v] && write[w] && (v != w || h != g)
                && bank_of(write_row[v][2:0], 1'(h)) == bank_of(write_row[w][2:0], 1'(g))) begin
              write_conflict = 1'b1;
            end
          end
        end
      end
    end
  end

  a_read_one_row_per_bank :
  assert property (read |-> !read_conflict);

  a_write_one_row_per_bank :
  assert property (!write_conflict);

  a_read_known :
  assert property (read |-> !$isunknown({read_split, read_ok}));

  // COVERAGE
  c_eight_banks_read :
  cover property (read && read_ok == '1);

endmodule
