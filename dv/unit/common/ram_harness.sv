// Random reads and writes against an array model for one kt_ram_sp or kt_ram_1r1w.
module ram_harness #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter bit TWO_PORT = 1'b0,
    parameter int OPERATIONS = 20000,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;

  if (TWO_PORT) begin : g_two_port
    kt_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rdata),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wdata)
    );
  end else begin : g_single_port
    kt_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  // MODEL
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  bit read_valid;
  logic [WIDTH-1:0] read_expected;
  int operations;
  int reads_checked;
  int held_checks;
  int collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_address();
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  // Requests are driven at the falling edge. Read data is compared in every
  // cycle from the one after the read until the next request that may change it.
  always @(negedge clk) begin
    if (!rst_n) begin
      en = 1'b0;
      we = 1'b0;
      rd_en = 1'b0;
      wr_en = 1'b0;
      addr = '0;
      rd_addr = '0;
      wr_addr = '0;
      wdata = '0;
      read_valid = 1'b0;
      operations = 0;
      reads_checked = 0;
      held_checks = 0;
      collisions = 0;
      done = 1'b0;
      foreach (written[index]) written[index] = 1'b0;
    end else if (!done) begin
      if (read_valid) begin
        if (rdata !== read_expected) begin
          $fatal(1, "%m: read data %h, expected %h", rdata, read_expected);
        end
        held_checks++;
      end

      if (TWO_PORT) begin
        rd_en   = $urandom_range(2) != 0;
        wr_en   = $urandom_range(2) != 0;
        wr_addr = random_address();
        rd_addr = ($urandom_range(3) == 0) ? wr_addr : random_address();
        wdata   = random_word();
        if (rd_en) begin
          read_valid = written[rd_addr];
          read_expected = model[rd_addr];
          if (read_valid) reads_checked++;
          if (read_valid && wr_en && rd_addr == wr_addr) collisions++;
        end
        if (wr_en) begin
          model[wr_addr]   = wdata;
          written[wr_addr] = 1'b1;
        end
        operations += int'(rd_en) + int'(wr_en);
      end else begin
        en = $urandom_range(3) != 0;
        we = $urandom_range(1) != 0;
        addr = random_address();
        wdata = random_word();
        if (en) begin
          read_valid = !we && written[addr];
          read_expected = model[addr];
          if (read_valid) reads_checked++;
          if (we) begin
            model[addr]   = wdata;
            written[addr] = 1'b1;
          end
          operations++;
        end
      end

      if (operations >= OPERATIONS) begin
        $display("%m: %0d requests, %0d reads checked, %0d read-data cycles, %0d read-during-write",
                 operations, reads_checked, held_checks, collisions);
        if (reads_checked < OPERATIONS / 8 || (TWO_PORT && collisions == 0)) begin
          $fatal(1, "%m: too few checked reads or no read-during-write on one address");
        end
        done = 1'b1;
        en = 1'b0;
        rd_en = 1'b0;
        wr_en = 1'b0;
      end
    end
  end

endmodule
