// Leading-zero count by a balanced tree, for normalizers.
module kt_lzc #(
    parameter int WIDTH = 40,
    localparam int COUNT_WIDTH = $clog2(WIDTH + 1)
) (
    input  logic [      WIDTH-1:0] in_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int PADDED = 1 << LEVELS;

  // Padding ones below the input stop the count at WIDTH.
  logic [PADDED-1:0] padded;

  always_comb begin
    padded = '1;
    padded[PADDED-1-:WIDTH] = in_data;
  end

  // TREE
  // Node n of level l covers 2^l bits. Its count is the zeros above its
  // first one, and an all-zero node counts 2^l - 1.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int NODES = PADDED >> l;

    logic [ NODES-1:0] zero;
    logic [LEVELS-1:0] partial[NODES];

    if (l == 0) begin : g_leaf
      for (genvar n = 0; n < NODES; n++) begin : g_node
        assign zero[n] = !padded[n];
        assign partial[n] = '0;
      end
    end else begin : g_merge
      for (genvar n = 0; n < NODES; n++) begin : g_node
        logic high_zero;
        logic [LEVELS-1:0] high;
        logic [LEVELS-1:0] low;

        assign high_zero = g_level[l-1].zero[2*n+1];
        assign high = g_level[l-1].partial[2*n+1];
        assign low = g_level[l-1].partial[2*n];
        assign zero[n] = high_zero && g_level[l-1].zero[2*n];
        assign partial[n] = high_zero ? (low | LEVELS'(1 << (l - 1))) : high;
      end
    end
  end

  assign count = g_level[LEVELS].zero[0] ? COUNT_WIDTH'(WIDTH)
                                          : COUNT_WIDTH'(g_level[LEVELS].partial[0]);

endmodule
