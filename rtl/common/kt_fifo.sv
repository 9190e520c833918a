// Synchronous first-word fall-through FIFO on flops or on a two-port RAM.
module kt_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int FLOP_MAX_BITS = 4096,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = WIDTH * DEPTH > FLOP_MAX_BITS;

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign in_ready = count != COUNT_WIDTH'(DEPTH);

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  function automatic logic [PTR_WIDTH-1:0] next_ptr(logic [PTR_WIDTH-1:0] ptr);
    return (ptr == PTR_WIDTH'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_WIDTH-1:0] wr_ptr;
    logic [PTR_WIDTH-1:0] rd_ptr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (push) begin
          wr_ptr <= next_ptr(wr_ptr);
        end
        if (pop) begin
          rd_ptr <= next_ptr(rd_ptr);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr] <= in_data;
      end
    end

    assign out_valid = count != '0;
    assign out_data  = (32'(rd_ptr) < DEPTH) ? mem[rd_ptr] : '0;

  end else begin : g_ram

    // The RAM feeds a two-entry output stage so that the head word is always
    // registered. A push into an empty RAM goes straight to the stage when it
    // has room, which keeps the fall-through latency at one cycle.
    localparam int STAGE_DEPTH = 2;

    logic [PTR_WIDTH-1:0] wr_ptr;
    logic [PTR_WIDTH-1:0] rd_ptr;
    logic [COUNT_WIDTH-1:0] ram_count;
    logic read_pending;
    logic ram_read;
    logic ram_write;
    logic bypass;
    logic [WIDTH-1:0] ram_rd_data;

    logic [WIDTH-1:0] stage_data[STAGE_DEPTH];
    logic stage_head;
    logic [1:0] stage_count;
    logic [1:0] stage_load;
    logic stage_first;
    logic stage_second;
    logic bypass_slot;

    // RAM AND OUTPUT STAGE FLOW
    assign stage_load = stage_count + 2'(read_pending) - 2'(pop);
    assign bypass = push && (ram_count == '0) && (stage_load <= 2'd1);
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count != '0) && (stage_load <= 2'd1);

    kt_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk(clk),
        .rd_en(ram_read),
        .rd_addr(rd_ptr),
        .rd_data(ram_rd_data),
        .wr_en(ram_write),
        .wr_addr(wr_ptr),
        .wr_data(in_data)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        ram_count <= '0;
        read_pending <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr <= next_ptr(wr_ptr);
        end
        if (ram_read) begin
          rd_ptr <= next_ptr(rd_ptr);
        end
        if (ram_write != ram_read) begin
          ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
        end
        read_pending <= ram_read;
      end
    end

    // OUTPUT STAGE
    // The read word is older than a bypassed word arriving in the same cycle,
    // so it takes the first free slot.
    assign stage_first  = stage_head ^ stage_count[0];
    assign stage_second = !stage_first;
    assign bypass_slot  = read_pending ? stage_second : stage_first;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_head  <= 1'b0;
        stage_count <= '0;
      end else begin
        if (pop) begin
          stage_head <= !stage_head;
        end
        stage_count <= stage_count + 2'(read_pending) + 2'(bypass) - 2'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending) begin
        stage_data[stage_first] <= ram_rd_data;
      end
      if (bypass) begin
        stage_data[bypass_slot] <= in_data;
      end
    end

    assign out_valid = stage_count != '0;
    assign out_data  = stage_data[stage_head];

  end

endmodule
