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
  localparam int UnitIds = 1 << UnitW;
  localparam int CoreIds = 1 << CoreW;
  localparam int ExpBias = 34;
  localparam int DoneDepth = 4;  // finished inverses waiting for the response port

  // unit u is context u / Cores of core u % Cores
  function automatic logic [UnitW-1:0] unit_of(input logic [CoreW-1:0] core,
                                               input logic [CtxIdW-1:0] ctx);
    return UnitW'(int'(ctx) * Cores + int'(core));
  endfunction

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
  logic                    load_valid    [Cores];
  logic                    core_release  [Cores];
  logic                    core_accept   [Cores];
  logic                    core_x_rd_en  [Cores];
  logic                    core_free     [Cores];
  logic                    core_starving [Cores];
  logic                    core_adopt    [Cores];
  logic     [  CtxIdW-1:0] core_adopt_ctx[Cores];
  logic     [Contexts-1:0] core_done     [Cores];
  logic     [Contexts-1:0] core_loaded   [Cores];
  logic     [Contexts-1:0] core_failed   [Cores];
  logic     [     SxW-1:0] core_sx       [Cores] [Contexts];
  kt_cm18_t [   Lanes-1:0] core_x_data   [Cores];

  // Core flags are read through copies padded with zeros to a power of two, because a core
  // index past the last core must read the same in simulation and in the netlist.
  logic     [ CoreIds-1:0] free_core;
  logic     [ CoreIds-1:0] starving_core;

  always_comb begin
    free_core = '0;
    starving_core = '0;
    for (int g = 0; g < Cores; g++) begin
      free_core[g] = core_free[g];
      starving_core[g] = core_starving[g];
    end
  end

  // INPUT
  // Each request loads into the spare A' buffer of a core, the cores taking turns. One idle cycle
  // after each request lets the chosen core mark its spare buffer taken before the next choice.
  logic loading;
  logic gap;
  logic [CoreW-1:0] load_core;
  logic [CoreW-1:0] last_core;
  logic [IdxW-1:0] load_row;
  logic pick_valid;
  logic [CoreW-1:0] pick_core;
  logic req_fire;
  logic [CoreW-1:0] req_core;

  // a core with an idle context goes first
  always_comb begin
    int               candidate;
    logic [CoreW-1:0] core;
    logic             urgent;
    pick_valid = 1'b0;
    pick_core  = '0;
    candidate  = 0;
    core       = '0;
    urgent     = 1'b0;
    for (int offset = 1; offset <= Cores; offset++) begin
      candidate = int'(last_core) + offset;
      if (candidate >= Cores) begin
        candidate = candidate - Cores;
      end
      core = CoreW'(candidate);
      if ((free_core[core] && !pick_valid) || (starving_core[core] && !urgent)) begin
        pick_valid = 1'b1;
        pick_core  = core;
        urgent     = starving_core[core];
      end
    end
  end

  assign req.ready = !gap && (loading || pick_valid);
  assign req_fire  = req.valid && req.ready;
  assign req_core  = loading ? load_core : pick_core;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
      gap <= 1'b0;
      load_core <= '0;
      last_core <= CoreW'(Cores - 1);
      load_row <= '0;
    end else begin
      gap <= req_fire && req.last;
      if (req_fire) begin
        loading   <= !req.last;
        load_core <= req_core;
        last_core <= req_core;
        load_row  <= req.last ? '0 : load_row + 1'b1;
      end
    end
  end

  // registered row towards the chosen core
  logic load_q_valid;
  logic [CoreW-1:0] load_q_core;
  logic [IdxW-1:0] load_q_row;
  logic load_q_first;
  logic [4:0] load_q_layers;
  kt_cm18_t [Lanes-1:0] load_q_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_q_valid <= 1'b0;
    end else begin
      load_q_valid <= req_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      load_q_core <= req_core;
      load_q_row <= load_row;
      load_q_first <= !loading;
      load_q_layers <= req.info.flags.layers;
      load_q_data <= req.data;
    end
  end

  // SIDE INFORMATION
  // held per core for the matrix in the spare buffer, then per unit from its adoption
  kt_gram_info_t spare_info[Cores];
  logic [5:0] spare_slot[Cores];
  kt_gram_info_t unit_info[Units];
  logic [5:0] unit_slot[Units];

  always_ff @(posedge clk) begin
    if (req_fire && !loading) begin
      spare_info[req_core] <= req.info;
      spare_slot[req_core] <= req.slot;
    end
    for (int g = 0; g < Cores; g++) begin
      if (core_adopt[g]) begin
        unit_info[unit_of(CoreW'(g), core_adopt_ctx[g])] <= spare_info[g];
        unit_slot[unit_of(CoreW'(g), core_adopt_ctx[g])] <= spare_slot[g];
      end
    end
  end

  // UNIT RECORDS
  // padded with zeros to a power of two, so that a unit index past the last unit reads zero
  typedef struct packed {
    logic           done;
    logic           loaded;
    logic           failed;
    logic [SxW-1:0] sx;
    kt_gram_info_t  info;
    logic [5:0]     slot;
  } unit_record_t;

  unit_record_t unit_records[UnitIds];

  always_comb begin
    for (int u = 0; u < UnitIds; u++) begin
      unit_records[u] = '0;
    end
    for (int u = 0; u < Units; u++) begin
      unit_records[u].done = core_done[u%Cores][u/Cores];
      unit_records[u].loaded = core_loaded[u%Cores][u/Cores];
      unit_records[u].failed = core_failed[u%Cores][u/Cores];
      unit_records[u].sx = core_sx[u%Cores][u/Cores];
      unit_records[u].info = unit_info[u];
      unit_records[u].slot = unit_slot[u];
    end
  end

  // CORES
  logic [UnitW-1:0] stream_unit;
  logic [IdxW-1:0] stream_row;
  logic streaming;
  logic stream_ending;
  logic accept_valid;
  logic [UnitW-1:0] accept_unit;

  for (genvar g = 0; g < Cores; g++) begin : g_core
    assign load_valid[g]   = load_q_valid && load_q_core == CoreW'(g);
    assign core_accept[g]  = accept_valid && core_of(accept_unit) == CoreW'(g);
    assign core_release[g] = stream_ending && core_of(stream_unit) == CoreW'(g);
    assign core_x_rd_en[g] = streaming && core_of(stream_unit) == CoreW'(g);

    kt_chol_core #(
        .Contexts(Contexts)
    ) u_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .load_valid   (load_valid[g]),
        .load_row     (load_q_row),
        .load_first   (load_q_first),
        .load_layers  (load_q_layers),
        .load_data    (load_q_data),
        .spare_free   (core_free[g]),
        .starving     (core_starving[g]),
        .adopt_valid  (core_adopt[g]),
        .adopt_ctx    (core_adopt_ctx[g]),
        .ctx_done     (core_done[g]),
        .ctx_loaded   (core_loaded[g]),
        .ctx_failed   (core_failed[g]),
        .ctx_sx       (core_sx[g]),
        .accept_valid (core_accept[g]),
        .accept_ctx   (ctx_of(accept_unit)),
        .release_valid(core_release[g]),
        .release_ctx  (ctx_of(stream_unit)),
        .x_rd_en      (core_x_rd_en[g]),
        .x_rd_addr    ({ctx_of(stream_unit), stream_row}),
        .x_rd_data    (core_x_data[g])
    );
  end

  // COMPLETION QUEUE
  // A finished context hands its side information to the queue and takes the next matrix while
  // its X waits in the X RAM for the response port. Finished contexts take turns.
  typedef struct packed {
    logic [UnitW-1:0] unit;
    kt_gram_info_t    info;
    logic [5:0]       slot;
    logic             loaded;
    logic             failed;
    logic [SxW-1:0]   sx;
  } done_entry_t;

  logic [UnitW-1:0] last_accept;
  logic done_pick_valid;
  logic [UnitW-1:0] done_pick_unit;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  done_entry_t queue_in;
  done_entry_t queue_out;

  always_comb begin
    int               candidate;
    logic [UnitW-1:0] unit;
    done_pick_valid = 1'b0;
    done_pick_unit  = '0;
    candidate       = 0;
    unit            = '0;
    for (int offset = Units; offset >= 1; offset--) begin
      candidate = int'(last_accept) + offset;
      if (candidate >= Units) begin
        candidate = candidate - Units;
      end
      unit = UnitW'(candidate);
      if (unit_records[unit].done) begin
        done_pick_valid = 1'b1;
        done_pick_unit  = unit;
      end
    end
  end

  assign accept_valid = done_pick_valid && queue_ready;
  assign accept_unit  = done_pick_unit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_accept <= '0;
    end else if (accept_valid) begin
      last_accept <= accept_unit;
    end
  end

  always_comb begin
    queue_in.unit   = accept_unit;
    queue_in.info   = unit_records[accept_unit].info;
    queue_in.slot   = unit_records[accept_unit].slot;
    queue_in.loaded = unit_records[accept_unit].loaded;
    queue_in.failed = unit_records[accept_unit].failed;
    queue_in.sx     = unit_records[accept_unit].sx;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  kt_fifo #(
      .WIDTH($bits(done_entry_t)),
      .DEPTH(DoneDepth)
  ) u_done_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept_valid),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT
  // A failed inverse sends X = 0 without reading its rows.
  logic [4:0] stream_layers;
  logic stream_loaded;
  logic stream_failed;
  logic [SxW-1:0] stream_sx;
  kt_gram_info_t stream_info;
  logic [5:0] stream_slot;

  assign queue_pop = !streaming && queue_valid;
  assign stream_ending = streaming && 5'(stream_row) == stream_layers - 5'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming   <= 1'b0;
      stream_unit <= '0;
      stream_row  <= '0;
    end else if (!streaming) begin
      if (queue_valid) begin
        streaming   <= 1'b1;
        stream_unit <= queue_out.unit;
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
    if (queue_pop) begin
      stream_layers <= queue_out.info.flags.layers;
      stream_loaded <= queue_out.loaded;
      stream_failed <= queue_out.failed;
      stream_sx <= queue_out.sx;
      stream_info <= queue_out.info;
      stream_slot <= queue_out.slot;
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
    read_info.gram = stream_info;
    read_info.inv_exp = stream_failed ? '0 : KtShiftW'(stream_sx) - KtShiftW'(ExpBias);
    read_info.loaded = stream_loaded && !stream_failed;
    read_info.failed = stream_failed;
    read_info.promoted = 1'b0;
    read_info.step_err = '0;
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
      read_slot <= stream_slot;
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
