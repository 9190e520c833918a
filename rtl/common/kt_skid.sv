// Two-entry skid buffer that registers in_ready as well as the data path.
module kt_skid #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic load_out;
  logic load_skid;
  logic drain_skid;

  assign in_ready   = !skid_valid;

  // A word that arrives while the output register is stalled parks in the
  // skid register, which then drains before any new input is taken.
  assign load_out   = in_valid && in_ready && (!out_valid || out_ready);
  assign load_skid  = in_valid && in_ready && out_valid && !out_ready;
  assign drain_skid = skid_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (drain_skid) begin
        skid_valid <= 1'b0;
      end else if (load_skid) begin
        skid_valid <= 1'b1;
      end
      if (load_out || drain_skid) begin
        out_valid <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_skid) begin
      out_data <= skid_data;
    end else if (load_out) begin
      out_data <= in_data;
    end
    if (load_skid) begin
      skid_data <= in_data;
    end
  end

endmodule
