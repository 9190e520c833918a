// Reciprocal by table seed and one Newton step, five cycles deep.
module kt_recip #(
    parameter int TAG_WIDTH = 8,
    localparam int DATA_WIDTH = 18,
    localparam int LATENCY = 5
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

  localparam int INDEX_LSB = 10;
  localparam int INDEX_WIDTH = 7;
  localparam int T_WIDTH = DATA_WIDTH + 1;
  localparam int U_WIDTH = DATA_WIDTH + 2;
  localparam logic [U_WIDTH-1:0] TWO = U_WIDTH'(1 << 19);
  localparam logic [U_WIDTH-1:0] OUT_MAX = U_WIDTH'((1 << DATA_WIDTH) - 1);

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

  kt_recip_table u_table (
      .index(in_data[INDEX_LSB+:INDEX_WIDTH]),
      .value(seed_lookup)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      x1 <= in_data;
      seed1 <= seed_lookup;
    end
  end

  // STAGE 2 SEED TIMES INPUT
  logic [2*DATA_WIDTH-1:0] product2_full;
  logic [DATA_WIDTH-1:0] seed2;
  logic [T_WIDTH-1:0] t2;

  assign product2_full = x1 * seed1;

  always_ff @(posedge clk) begin
    if (en) begin
      seed2 <= seed1;
      t2 <= T_WIDTH'(product2_full >> 17);
    end
  end

  // STAGE 3 NEWTON FACTOR
  // t2 is below 2^19 by its width, so 2 - t never goes negative and the
  // clamp at zero of the algorithm needs no logic.
  logic [DATA_WIDTH-1:0] seed3;
  logic [U_WIDTH-1:0] u3;

  always_ff @(posedge clk) begin
    if (en) begin
      seed3 <= seed2;
      u3 <= TWO - U_WIDTH'(t2);
    end
  end

  // STAGE 4 REFINED ESTIMATE
  logic [DATA_WIDTH+U_WIDTH-1:0] product4_full;
  logic [U_WIDTH-1:0] y4;

  assign product4_full = seed3 * u3;

  always_ff @(posedge clk) begin
    if (en) begin
      y4 <= U_WIDTH'(product4_full >> 18);
    end
  end

  // STAGE 5 SATURATION
  always_ff @(posedge clk) begin
    if (en) begin
      out_data <= (y4 > OUT_MAX) ? OUT_MAX[DATA_WIDTH-1:0] : y4[DATA_WIDTH-1:0];
    end
  end

endmodule
