// Reciprocal square root by table seed and one Newton step, six cycles deep.
module kt_rsqrt #(
    parameter int TAG_WIDTH = 8,
    localparam int DATA_WIDTH = 18,
    localparam int LATENCY = 6
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  en,
    input  logic                  in_valid,
    input  logic [ TAG_WIDTH-1:0] in_tag,
    input  logic [DATA_WIDTH-1:0] in_data,
    output logic                  out_valid,
    output logic [ TAG_WIDTH-1:0] out_tag,
    output logic [DATA_WIDTH-1:0] out_data
);

  localparam int INDEX_LSB = 11;
  localparam int WIDE_WIDTH = DATA_WIDTH + 1;
  localparam logic [WIDE_WIDTH-1:0] THREE_HALVES = WIDE_WIDTH'(3 << 17);
  localparam logic [WIDE_WIDTH-1:0] OUT_MAX = WIDE_WIDTH'((1 << DATA_WIDTH) - 1);

  logic [LATENCY-1:0] valid;
  logic [TAG_WIDTH-1:0] tag[LATENCY];

  // VALID AND TAG PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (en) begin
      valid <= {valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      tag[0] <= in_tag;
      for (int stage = 1; stage < LATENCY; stage++) begin
        tag[stage] <= tag[stage-1];
      end
    end
  end

  assign out_valid = valid[LATENCY-1];
  assign out_tag   = tag[LATENCY-1];

  // STAGE 1 SEED
  logic [DATA_WIDTH-1:0] seed_lookup;
  logic [DATA_WIDTH-1:0] x1;
  logic [DATA_WIDTH-1:0] seed1;

  kt_rsqrt_table u_table (
      .index(in_data[DATA_WIDTH-1:INDEX_LSB]),
      .value(seed_lookup)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      x1 <= in_data;
      seed1 <= seed_lookup;
    end
  end

  // STAGE 2 SEED SQUARED
  logic [2*DATA_WIDTH-1:0] square_full;
  logic [  DATA_WIDTH-1:0] x2;
  logic [  DATA_WIDTH-1:0] seed2;
  logic [  WIDE_WIDTH-1:0] square2;

  assign square_full = seed1 * seed1;

  always_ff @(posedge clk) begin
    if (en) begin
      x2 <= x1;
      seed2 <= seed1;
      square2 <= WIDE_WIDTH'(square_full >> 17);
    end
  end

  // STAGE 3 TIMES INPUT
  logic [DATA_WIDTH+WIDE_WIDTH-1:0] product3_full;
  logic [DATA_WIDTH-1:0] seed3;
  logic [WIDE_WIDTH-1:0] t3;

  assign product3_full = x2 * square2;

  always_ff @(posedge clk) begin
    if (en) begin
      seed3 <= seed2;
      t3 <= WIDE_WIDTH'(product3_full >> 18);
    end
  end

  // STAGE 4 NEWTON FACTOR
  logic [DATA_WIDTH-1:0] seed4;
  logic [WIDE_WIDTH-1:0] u4;

  always_ff @(posedge clk) begin
    if (en) begin
      seed4 <= seed3;
      u4 <= (t3 > THREE_HALVES) ? '0 : THREE_HALVES - t3;
    end
  end

  // STAGE 5 REFINED ESTIMATE
  logic [DATA_WIDTH+WIDE_WIDTH-1:0] product5_full;
  logic [WIDE_WIDTH-1:0] y5;

  assign product5_full = seed4 * u4;

  always_ff @(posedge clk) begin
    if (en) begin
      y5 <= WIDE_WIDTH'(product5_full >> 18);
    end
  end

  // STAGE 6 SATURATION
  always_ff @(posedge clk) begin
    if (en) begin
      out_data <= (y5 > OUT_MAX) ? OUT_MAX[DATA_WIDTH-1:0] : y5[DATA_WIDTH-1:0];
    end
  end

endmodule
