// Cholesky inversion engine: A' in, the explicit inverse X out, subcarriers interleaved.
module kt_chol
  import kt_pkg::*;
  import kt_chol_pkg::*;
#(
    parameter int Cores    = 5,
    parameter int Contexts = 3   // matrices in flight per core
) (
    input logic         clk,
    input logic         rst_n,
          kt_mat_if.dst req,
          kt_mat_if.src rsp
);

  localparam int Units = Cores * Contexts;
  localparam int UnitW = (Units > 1) ? $clog2(Units) : 1;
  localparam int CoreW = (Cores > 1) ? $clog2(Cores) : 1;
  localparam int ExpBias = 34;

  // unit u is context u / Cores of core u % Cores, so that new matrices spread over the cores
  function automatic logic [CoreW-1:0] core_of(input logic [UnitW-1:0] unit);
    for (int u = 0; u < Units; u++) begin
      if (unit == UnitW'(u)) begin
        return CoreW'(u % Cores);
      end
    end
    return '0;
  endfunction

  function automatic logic [CtxIdW-1:0] ctx_of(input logic [UnitW-1:0] unit);
    for (int u = 0; u < Units; u++) begin
      if (unit == UnitW'(u)) begin
        return CtxIdW'(u / Cores);
      end
    end
    return '0;
  endfunction

  // CORE PORTS
  logic                    load_valid  [Cores];
  logic                    core_release[Cores];
  logic                    core_x_rd_en[Cores];
  logic     [Contexts-1:0] core_idle   [Cores];
  logic     [Contexts-1:0] core_done   [Cores];
  logic     [Contexts-1:0] core_loaded [Cores];
  logic     [Contexts-1:0] core_failed [Cores];
  logic     [     SxW-1:0] core_sx     [Cores] [Contexts];
  kt_cm18_t [   Lanes-1:0] core_x_data [Cores];

  logic     [   Units-1:0] unit_idle;
  logic     [   Units-1:0] unit_done;
  logic     [   Units-1:0] unit_loaded;
  logic     [   Units-1:0] unit_failed;
  logic     [     SxW-1:0] unit_sx     [Units];

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      unit_idle[u] = core_idle[u%Cores][u/Cores];
      unit_done[u] = core_done[u%Cores][u/Cores];
      unit_loaded[u] = core_loaded[u%Cores][u/Cores];
      unit_failed[u] = core_failed[u%Cores][u/Cores];
      unit_sx[u] = core_sx[u%Cores][u/Cores];
    end
  end

  // INPUT
  // One idle cycle after each request lets the chosen context leave the idle set before the
  // next choice.
  logic loading;
  logic gap;
  logic [UnitW-1:0] load_unit;
  logic [IdxW-1:0] load_row;
  logic pick_valid;
  logic [UnitW-1:0] pick_unit;
  logic req_fire;
  logic [UnitW-1:0] req_unit;

  always_comb begin
    pick_valid = 1'b0;
    pick_unit  = '0;
    for (int u = Units - 1; u >= 0; u--) begin
      if (unit_idle[u]) begin
        pick_valid = 1'b1;
        pick_unit  = UnitW'(u);
      end
    end
  end

  assign req.ready = !gap && (loading || pick_valid);
  assign req_fire  = req.valid && req.ready;
  assign req_unit  = loading ? load_unit : pick_unit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
      gap <= 1'b0;
      load_unit <= '0;
      load_row <= '0;
    end else begin
      gap <= req_fire && req.last;
      if (req_fire) begin
        loading   <= !req.last;
        load_unit <= req_unit;
        load_row  <= req.last ? '0 : load_row + 1'b1;
      end
    end
  end

  // registered row towards the chosen core
  logic load_q_valid;
  logic [UnitW-1:0] load_q_unit;
  logic [IdxW-1:0] load_q_row;
  logic load_q_first;
  logic load_q_last;
  logic [4:0] load_q_layers;
  kt_cm18_t [Lanes-1:0] load_q_data;
  kt_gram_info_t unit_info[Units];
  logic [5:0] unit_slot[Units];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q_valid <= 1'b0;
    end else begin
      load_q_valid <= req_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      load_q_unit <= req_unit;
      load_q_row <= load_row;
      load_q_first <= !loading;
      load_q_last <= req.last;
      load_q_layers <= req.info.flags.layers;
      load_q_data <= req.data;
    end
    if (req_fire && !loading) begin
      unit_info[req_unit] <= req.info;
      unit_slot[req_unit] <= req.slot;
    end
  end

  // CORES
  logic [UnitW-1:0] stream_unit;
  logic [IdxW-1:0] stream_row;
  logic streaming;
  logic stream_ending;

  for (genvar g = 0; g < Cores; g++) begin : g_core
    assign load_valid[g]   = load_q_valid && core_of(load_q_unit) == CoreW'(g);
    assign core_release[g] = stream_ending && core_of(stream_unit) == CoreW'(g);
    assign core_x_rd_en[g] = streaming && core_of(stream_unit) == CoreW'(g);

    kt_chol_core #(
        .Contexts(Contexts)
    ) u_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .load_valid   (load_valid[g]),
        .load_ctx     (ctx_of(load_q_unit)),
        .load_row     (load_q_row),
        .load_first   (load_q_first),
        .load_last    (load_q_last),
        .load_layers  (load_q_layers),
        .load_data    (load_q_data),
        .ctx_idle     (core_idle[g]),
        .ctx_done     (core_done[g]),
        .ctx_loaded   (core_loaded[g]),
        .ctx_failed   (core_failed[g]),
        .ctx_sx       (core_sx[g]),
        .release_valid(core_release[g]),
        .release_ctx  (ctx_of(stream_unit)),
        .x_rd_en      (core_x_rd_en[g]),
        .x_rd_addr    ({ctx_of(stream_unit), stream_row}),
        .x_rd_data    (core_x_data[g])
    );
  end

  // OUTPUT
  // Finished contexts take turns. A failed context sends X = 0 without reading its rows.
  logic [UnitW-1:0] last_stream;
  logic out_pick_valid;
  logic [UnitW-1:0] out_pick_unit;
  logic [4:0] stream_layers;
  logic stream_loaded;
  logic stream_failed;
  logic [SxW-1:0] stream_sx;

  always_comb begin
    int candidate;
    out_pick_valid = 1'b0;
    out_pick_unit  = '0;
    candidate      = 0;
    for (int offset = Units; offset >= 1; offset--) begin
      candidate = int'(last_stream) + offset;
      if (candidate >= Units) begin
        candidate = candidate - Units;
      end
      if (unit_done[candidate]) begin
        out_pick_valid = 1'b1;
        out_pick_unit  = UnitW'(candidate);
      end
    end
  end

  assign stream_ending = streaming && 5'(stream_row) == stream_layers - 5'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming   <= 1'b0;
      last_stream <= '0;
      stream_unit <= '0;
      stream_row  <= '0;
    end else if (!streaming) begin
      if (out_pick_valid) begin
        streaming   <= 1'b1;
        stream_unit <= out_pick_unit;
        last_stream <= out_pick_unit;
        stream_row  <= '0;
      end
    end else begin
      stream_row <= stream_row + 1'b1;
      if (stream_ending) begin
        streaming <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!streaming && out_pick_valid) begin
      stream_layers <= unit_info[out_pick_unit].flags.layers;
      stream_loaded <= unit_loaded[out_pick_unit];
      stream_failed <= unit_failed[out_pick_unit];
      stream_sx <= unit_sx[out_pick_unit];
    end
  end

  // RESPONSE REGISTERS
  logic read_valid;
  logic read_last;
  logic [IdxW-1:0] read_row;
  logic [UnitW-1:0] read_unit;
  kt_eq_info_t read_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      rsp.valid  <= 1'b0;
    end else begin
      read_valid <= streaming;
      rsp.valid  <= read_valid;
    end
  end

  always_comb begin
    read_info.gram = unit_info[stream_unit];
    read_info.inv_exp = stream_failed ? '0 : KtShiftW'(stream_sx) - KtShiftW'(ExpBias);
    read_info.loaded = stream_loaded && !stream_failed;
    read_info.failed = stream_failed;
    read_info.promoted = 1'b0;
  end

  kt_eq_info_t read_info_q;
  logic [5:0] read_slot;
  logic read_failed;

  always_ff @(posedge clk) begin
    if (streaming) begin
      read_row <= stream_row;
      read_last <= stream_ending;
      read_unit <= stream_unit;
      read_info_q <= read_info;
      read_slot <= unit_slot[stream_unit];
      read_failed <= stream_failed;
    end
    if (read_valid) begin
      rsp.info  <= read_info_q;
      rsp.slot  <= read_slot;
      rsp.is_mf <= 1'b0;
      rsp.row   <= read_row;
      rsp.last  <= read_last;
      rsp.data  <= read_failed ? '0 : core_x_data[core_of(read_unit)];
    end
  end

endmodule
