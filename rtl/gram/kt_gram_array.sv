// Operand banks, complex multiplier lanes and the antenna adder tree of the Gram array.
module kt_gram_array
  import kt_pkg::*;
  import kt_gram_pkg::*;
#(
    parameter  int Lanes  = 256,
    localparam int Groups = Lanes / 16
) (
    input logic clk,
    input logic rst_n,

    // OPERAND WRITE, one antenna pair per beat
    input logic                                       write_en,
    input logic                                       write_bank,
    input logic     [           1:0]                  write_size,
    input logic     [KtAntPairW-1:0]                  write_pair,
    input kt_iq16_t [           1:0][KtMaxLayers-1:0] write_h,
    input kt_iq16_t [           1:0][  KtSymbols-1:0] write_y,

    // ISSUE, one product per group
    input gram_token_t                            issue_token,
    input logic        [Groups-1:0][         3:0] issue_left,
    input logic        [Groups-1:0][GramSelW-1:0] issue_right,

    // SUMS, one product per slot
    output gram_token_t                   next_token,  // sum_token of the next cycle
    output gram_token_t                   sum_token,
    output gram_acc_t   [Groups-1:0]      sum_value,
    output logic        [Groups-1:0][5:0] sum_bits,    // nbits(fold()) of the larger part
    output logic        [Groups-1:0]      sum_nonzero
);

  localparam int Slots = 64;  // antenna slots, one per lane modulo 64
  localparam int Level1 = Lanes / 2;
  localparam int Level3 = Lanes / 8;
  localparam int Level4 = Lanes / 16;
  localparam int Level5 = Lanes / 32;
  localparam int Level6 = Lanes / 64;

  // OPERAND BANKS
  // Every antenna is written to each slot congruent to it modulo B, so lane l
  // always reads slot l mod 64 whatever the antenna count.
  kt_iq16_t h_store[2][Slots][KtMaxLayers];
  kt_iq16_t y_store[2][Slots][KtSymbols];

  // The beat is registered before it is written, so that the handshake of
  // the link does not enable the 115 kbit of the banks in the same cycle.
  // A bank is first read three cycles after its last beat is taken.
  logic stored_en;
  logic stored_bank;
  logic [1:0] stored_size;
  logic [KtAntPairW-1:0] stored_pair;
  kt_iq16_t [1:0][KtMaxLayers-1:0] stored_h;
  kt_iq16_t [1:0][KtSymbols-1:0] stored_y;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_en <= 1'b0;
    end else begin
      stored_en <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    stored_bank <= write_bank;
    stored_size <= write_size;
    stored_pair <= write_pair;
    stored_h <= write_h;
    stored_y <= write_y;
  end

  logic [5:0] size_mask;

  always_comb begin
    case (stored_size)
      2'd0: size_mask = 6'd15;
      2'd1: size_mask = 6'd31;
      default: size_mask = 6'd63;
    endcase
  end

  logic [Slots-1:0] slot_hit;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic [4:0] pair;

    assign pair = 5'((6'(slot) & size_mask) >> 1);
    assign slot_hit[slot] = stored_en && (pair == stored_pair);
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_hit[slot]) begin
        for (int layer = 0; layer < KtMaxLayers; layer++) begin
          h_store[stored_bank][slot][layer] <= stored_h[slot%2][layer];
        end
        for (int symbol = 0; symbol < KtSymbols; symbol++) begin
          y_store[stored_bank][slot][symbol] <= stored_y[slot%2][symbol];
        end
      end
    end
  end

  // OPERAND SELECT
  gram_token_t token[7];
  kt_iq16_t left_operand[Lanes];
  kt_iq16_t right_operand[Lanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 7; stage++) begin
        token[stage] <= '0;
      end
    end else begin
      token[0] <= issue_token;
      for (int stage = 1; stage < 7; stage++) begin
        token[stage] <= token[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_select
    logic [3:0] left_index;
    logic [GramSelW-1:0] right_index;

    always_comb begin
      case (issue_token.size)
        2'd0: begin
          left_index  = issue_left[lane>>4];
          right_index = issue_right[lane>>4];
        end
        2'd1: begin
          left_index  = issue_left[lane>>5];
          right_index = issue_right[lane>>5];
        end
        default: begin
          left_index  = issue_left[lane>>6];
          right_index = issue_right[lane>>6];
        end
      endcase
    end

    always_ff @(posedge clk) begin
      left_operand[lane] <= h_store[issue_token.operand][lane%Slots][left_index];
      if (right_index[4]) begin
        if (right_index[3:0] < 4'(KtSymbols)) begin
          right_operand[lane] <= y_store[issue_token.operand][lane%Slots][right_index[3:0]];
        end else begin
          right_operand[lane] <= '0;
        end
      end else begin
        right_operand[lane] <= h_store[issue_token.operand][lane%Slots][right_index[3:0]];
      end
    end
  end

  // PRODUCTS
  // conj(a) b = (a.i b.i + a.q b.q) + j (a.i b.q - a.q b.i)
  logic signed [2*KtIqW-1:0] product_ii[Lanes];
  logic signed [2*KtIqW-1:0] product_qq[Lanes];
  logic signed [2*KtIqW-1:0] product_iq[Lanes];
  logic signed [2*KtIqW-1:0] product_qi[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_multiply
    always_ff @(posedge clk) begin
      product_ii[lane] <= left_operand[lane].i * right_operand[lane].i;
      product_qq[lane] <= left_operand[lane].q * right_operand[lane].q;
      product_iq[lane] <= left_operand[lane].i * right_operand[lane].q;
      product_qi[lane] <= left_operand[lane].q * right_operand[lane].i;
    end
  end

  // TREE LEVELS 0 AND 1
  logic signed [33:0] level1_i[Level1];
  logic signed [33:0] level1_q[Level1];

  for (genvar node = 0; node < Level1; node++) begin : g_level1
    logic signed [32:0] even_i;
    logic signed [32:0] even_q;
    logic signed [32:0] odd_i;
    logic signed [32:0] odd_q;

    assign even_i = 33'(product_ii[2*node]) + 33'(product_qq[2*node]);
    assign even_q = 33'(product_iq[2*node]) - 33'(product_qi[2*node]);
    assign odd_i  = 33'(product_ii[2*node+1]) + 33'(product_qq[2*node+1]);
    assign odd_q  = 33'(product_iq[2*node+1]) - 33'(product_qi[2*node+1]);

    always_ff @(posedge clk) begin
      level1_i[node] <= 34'(even_i) + 34'(odd_i);
      level1_q[node] <= 34'(even_q) + 34'(odd_q);
    end
  end

  // TREE LEVELS 2 AND 3
  logic signed [35:0] level3_i[Level3];
  logic signed [35:0] level3_q[Level3];

  for (genvar node = 0; node < Level3; node++) begin : g_level3
    logic signed [34:0] low_i;
    logic signed [34:0] low_q;
    logic signed [34:0] high_i;
    logic signed [34:0] high_q;

    assign low_i  = 35'(level1_i[4*node]) + 35'(level1_i[4*node+1]);
    assign low_q  = 35'(level1_q[4*node]) + 35'(level1_q[4*node+1]);
    assign high_i = 35'(level1_i[4*node+2]) + 35'(level1_i[4*node+3]);
    assign high_q = 35'(level1_q[4*node+2]) + 35'(level1_q[4*node+3]);

    always_ff @(posedge clk) begin
      level3_i[node] <= 36'(low_i) + 36'(high_i);
      level3_q[node] <= 36'(low_q) + 36'(high_q);
    end
  end

  // TREE LEVELS 4 AND 5
  // Level 4 closes a 16-antenna product and level 5 a 32-antenna one, so both are kept.
  logic signed [36:0] level4_i[Level4];
  logic signed [36:0] level4_q[Level4];
  logic signed [37:0] level5_i[Level5];
  logic signed [37:0] level5_q[Level5];

  for (genvar node = 0; node < Level4; node++) begin : g_level4
    always_ff @(posedge clk) begin
      level4_i[node] <= 37'(level3_i[2*node]) + 37'(level3_i[2*node+1]);
      level4_q[node] <= 37'(level3_q[2*node]) + 37'(level3_q[2*node+1]);
    end
  end

  for (genvar node = 0; node < Level5; node++) begin : g_level5
    always_ff @(posedge clk) begin
      level5_i[node] <= (38'(level3_i[4*node]) + 38'(level3_i[4*node+1]))
          + (38'(level3_i[4*node+2]) + 38'(level3_i[4*node+3]));
      level5_q[node] <= (38'(level3_q[4*node]) + 38'(level3_q[4*node+1]))
          + (38'(level3_q[4*node+2]) + 38'(level3_q[4*node+3]));
    end
  end

  // LEVEL 6 AND SLOT SELECT
  gram_acc_t slot_value[Groups];

  for (genvar slot = 0; slot < Groups; slot++) begin : g_slot_select
    gram_acc_t level6;

    if (slot < Level6) begin : g_level6
      assign level6.i = KtAccW'(level5_i[2*slot]) + KtAccW'(level5_i[2*slot+1]);
      assign level6.q = KtAccW'(level5_q[2*slot]) + KtAccW'(level5_q[2*slot+1]);
    end else begin : g_no_level6
      assign level6 = '0;
    end

    always_ff @(posedge clk) begin
      case (token[4].size)
        2'd0: begin
          slot_value[slot].i <= KtAccW'(level4_i[slot]);
          slot_value[slot].q <= KtAccW'(level4_q[slot]);
        end
        2'd1: begin
          if (slot < Level5) begin
            slot_value[slot].i <= KtAccW'(level5_i[slot%Level5]);
            slot_value[slot].q <= KtAccW'(level5_q[slot%Level5]);
          end else begin
            slot_value[slot] <= '0;
          end
        end
        default: slot_value[slot] <= level6;
      endcase
    end
  end

  // MAGNITUDE
  for (genvar slot = 0; slot < Groups; slot++) begin : g_magnitude
    logic [5:0] bits_i;
    logic [5:0] bits_q;

    assign bits_i = gram_bits(slot_value[slot].i);
    assign bits_q = gram_bits(slot_value[slot].q);

    always_ff @(posedge clk) begin
      sum_value[slot] <= slot_value[slot];
      sum_bits[slot] <= (bits_i > bits_q) ? bits_i : bits_q;
      sum_nonzero[slot] <= (slot_value[slot].i != '0) || (slot_value[slot].q != '0);
    end
  end

  assign next_token = token[5];
  assign sum_token  = token[6];

endmodule
