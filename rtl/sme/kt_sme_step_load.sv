// Step request intake: A' and the base rows, then the initial inverse Z.
module kt_sme_step_load
  import kt_pkg::*;
  import kt_sme_step_pkg::*;
#(
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic                         clk,
    input  logic                         rst_n,
           kt_ctx_if.user                ctx,
           kt_step_if.dst                req,
    output logic          [         1:0] slot_full,
    output kt_step_slot_t                slot_info  [2],
    // rows of A' and of conj(Z) for compute, a cycle after the read
    input  logic                         a_read,
    input  logic                         z_read,
    input  logic                         read_slot,
    input  logic                         read_split,
    input  logic          [StepLanes-1:0] read_ok,
    input  logic          [StepLanes-1:0][KtLayerW-1:0] a_read_row,
    input  logic          [StepLanes-1:0][KtLayerW-1:0] z_read_row,
    output kt_row_t                      a_rows     [StepLanes],
    output kt_row_t                      z_columns  [StepLanes],
    input  logic                         release_valid,
    input  logic                         release_slot
);

  localparam int Layers = KtMaxLayers;
  localparam int CountW = KtLayerW + 1;
  localparam int DiffW = 8;  // d_i and Lz terms, signed
  localparam int LzWait = 2;
  localparam int LzGroups = 4;  // of 8 terms each


  typedef enum logic [1:0] {
    SlotFree,
    SlotLoading,
    SlotInit,
    SlotFull
  } slot_state_e;

  typedef enum logic [1:0] {
    InitIdle,
    InitWait,  // Lz or the initializer pipeline settles
    InitPass
  } init_state_e;

  // SLOT STATE
  slot_state_e state[2];
  init_state_e init_state;
  logic load_sel;
  logic accept;
  logic first_row;
  logic init_done;
  kt_step_req_t row_info;
  logic [4:0] row_layers;
  logic [CountW-1:0] pass_row;
  logic pass_read;
  logic pass_end;
  logic pass_write;
  logic shift_valid;
  logic shift_sel;
  logic shift_last;
  logic [KtLayerW-1:0] write_row;
  logic [KtLayerW-1:0] read_row;  // of the pass
  logic [KtLayerW-1:0] shift_row;
  logic write_sel;
  logic signed [ExpW-1:0] pass_exp;
  kt_row_t z_write_data;  // a row of conj(Z)

  assign row_info = req.info;
  assign row_layers = row_info.gram.flags.layers;
  assign req.ready = state[load_sel] == SlotFree || state[load_sel] == SlotLoading;
  assign accept = req.valid && req.ready;
  assign first_row = state[load_sel] == SlotFree;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[s] <= SlotFree;
      end else if (release_valid && release_slot == 1'(s)) begin
        state[s] <= SlotFree;
      end else if (init_done && shift_sel == 1'(s)) begin
        state[s] <= SlotFull;
      end else if (load_sel == 1'(s)) begin
        if (accept && req.last) begin
          state[s] <= SlotInit;
        end else if (accept) begin
          state[s] <= SlotLoading;
        end
      end
    end
    assign slot_full[s] = state[s] == SlotFull;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_sel <= 1'b0;
    end else if (pass_end) begin
      load_sel <= !load_sel;
    end
  end

  // REQUEST CONSTANTS
  logic approx;
  logic init_per_layer;
  logic [AlphaW-1:0] alpha;
  logic signed [KtShiftW-1:0] base_exp;
  logic signed [ExpW-1:0] channel_shift;  // 2 (eHc - eH)
  logic [4:0] layers;
  logic [Layers-1:0] layer_used;  // j < layers
  logic signed [DiffW-1:0] diff[Layers];  // d_i = e_i - ec_i
  logic [KtTagW-1:0] row_tag;

  assign row_tag = row_info.gram.flags.tag;

  always_ff @(posedge clk) begin
    if (accept && first_row) begin
      slot_info[load_sel].tag <= row_info.gram.flags.tag;
      slot_info[load_sel].sc <= row_info.gram.flags.sc;
      slot_info[load_sel].slot <= req.slot;
      slot_info[load_sel].layers <= row_layers;
      slot_info[load_sel].terms <= row_info.approx ? row_info.terms : KtTermsW'(1);
      slot_info[load_sel].tau <= ctx.ctx[row_tag].tau;
      slot_info[load_sel].layer_exp <= row_info.gram.layer_exp;
      approx <= row_info.approx;
      init_per_layer <= ctx.ctx[row_tag].init_per_layer;
      alpha <= ctx.ctx[row_tag].alpha;
      base_exp <= row_info.base_inv_exp;
      channel_shift <= 2 * (ExpW'(row_info.base_exp_h) - ExpW'(row_info.gram.flags.exp_h));
      layers <= row_layers;
      for (int l = 0; l < Layers; l++) begin
        diff[l] <= DiffW'(row_info.gram.layer_exp[l]) - DiffW'(row_info.base_layer_exp[l]);
        layer_used[l] <= l < int'(row_layers);
      end
    end
    if (init_done) begin
      slot_info[shift_sel].ze <= pass_exp;
    end
  end

  // ROW WRITES
  // The rows of A' take their upper triangle into the skewed banks, from
  // which the initializer and the pass read full rows. A base row is kept
  // whole, but below the diagonal as its conjugate, so that every entry
  // holds the upper-triangle value of the Hermitian base. Entries at and
  // above U are zero, and rows at and above U are masked where read.
  kt_row_t row_masked;
  kt_row_t base_masked;
  logic [KtLayerW-1:0] row_index;

  assign row_index = req.row;

  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      row_masked[j] = (j < int'(row_layers)) ? req.data[j] : '0;
      base_masked[j] = (j < int'(row_index)) ? conj18(row_masked[j]) : row_masked[j];
    end
  end

  logic upper_read;
  logic [KtLayerW-1:0] upper_read_row;
  logic [KtLayerW-1:0] upper_row;
  kt_row_t upper_data;
  kt_row_t a_full;  // row of A' with its lower part

  kt_sme_step_herm #(
      .ENTRY_WIDTH  ($bits(kt_cm18_t)),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_upper (
      .clk       (clk),
      .write     (accept && !req.base),
      .write_row (row_index),
      .write_data(row_masked),
      .read      (upper_read),
      .read_row  (upper_read_row),
      .read_data (upper_data)
  );

  always_ff @(posedge clk) begin
    if (upper_read) begin
      upper_row <= upper_read_row;
    end
  end

  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      a_full[j] = (j < int'(upper_row)) ? conj18(upper_data[j]) : upper_data[j];
    end
  end

  logic base_read;
  kt_row_t base_data;

  kt_ram_1r1w #(
      .WIDTH        ($bits(kt_row_t)),
      .DEPTH        (Layers),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_base (
      .clk    (clk),
      .rd_en  (base_read),
      .rd_addr(read_row),
      .rd_data(base_data),
      .wr_en  (accept && req.base),
      .wr_addr(row_index),
      .wr_data(base_masked)
  );

  // A' AND Z FOR COMPUTE
  // Both slots of each sit in one set of banks. A' is written as the pass
  // reads its rows, conj(Z) as the pass writes them.
  logic [0:0][KtLayerW-1:0] a_write_row;
  logic [0:0][KtLayerW-1:0] z_write_row;
  kt_row_t a_write_data[1];
  kt_row_t z_write_rows[1];

  assign a_write_row[0] = shift_row;
  assign a_write_data[0] = a_full;
  assign z_write_row[0] = write_row;
  assign z_write_rows[0] = z_write_data;

  kt_sme_step_bank #(
      .SETS         (2),
      .WRITES       (1),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_a_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (shift_valid),
      .write_set (shift_sel),
      .write_row (a_write_row),
      .write_data(a_write_data),
      .read      (a_read),
      .read_set  (read_slot),
      .read_split(read_split),
      .read_ok   (read_ok),
      .read_row  (a_read_row),
      .read_data (a_rows)
  );

  kt_sme_step_bank #(
      .SETS         (2),
      .WRITES       (1),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_z_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .write     (pass_write),
      .write_set (write_sel),
      .write_row (z_write_row),
      .write_data(z_write_rows),
      .read      (z_read),
      .read_set  (read_slot),
      .read_split(read_split),
      .read_ok   (read_ok),
      .read_row  (z_read_row),
      .read_data (z_columns)
  );

  // LZ OF THE BASE
  // Lz = max of nbits(fold(Xc_ij)) + d_i + d_j over the upper triangle,
  // one base row per cycle, in two stages.
  logic signed [DiffW-1:0] lz_term[Layers][2];
  logic lz_term_ok[Layers][2];
  logic lz_valid;
  logic lz_clear;
  logic signed [DiffW-1:0] lz_max;
  logic lz_any;

  assign lz_clear = accept && first_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lz_valid <= 1'b0;
    end else begin
      lz_valid <= accept && req.base;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Layers; j++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [KtMantW-1:0] component;
        component = (c == 0) ? row_masked[j].i : row_masked[j].q;
        lz_term[j][c] <= DiffW'(fold_bits(wide_t'(component))) + diff[row_index] + diff[j];
        lz_term_ok[j][c] <= j >= int'(row_index) && component != '0;
      end
    end
  end

  // The 32 terms of a row meet in a tree: groups of eight in one stage, the
  // four group results and the running value in the next.
  typedef struct packed {
    logic                    ok;
    logic signed [DiffW-1:0] value;
  } lz_pick_t;

  function automatic lz_pick_t larger(lz_pick_t a, lz_pick_t b);
    if (a.ok && (!b.ok || a.value >= b.value)) begin
      return a;
    end
    return b;
  endfunction

  lz_pick_t group_pick[LzGroups];
  lz_pick_t row_pick;
  logic lz_group_valid;

  always_ff @(posedge clk) begin
    for (int g = 0; g < LzGroups; g++) begin
      lz_pick_t level1[4];
      lz_pick_t level2[2];
      for (int k = 0; k < 4; k++) begin
        // term 8g + 2k + c is layer 4g + k, component c
        level1[k] = larger('{lz_term_ok[4*g+k][0], lz_term[4*g+k][0]},
                           '{lz_term_ok[4*g+k][1], lz_term[4*g+k][1]});
      end
      level2[0] = larger(level1[0], level1[1]);
      level2[1] = larger(level1[2], level1[3]);
      group_pick[g] <= larger(level2[0], level2[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lz_group_valid <= 1'b0;
    end else begin
      lz_group_valid <= lz_valid;
    end
  end

  assign row_pick = larger(larger(group_pick[0], group_pick[1]), larger(group_pick[2], group_pick[3]));

  always_ff @(posedge clk) begin
    if (lz_clear) begin
      lz_any <= 1'b0;
      lz_max <= '0;
    end else if (lz_group_valid && row_pick.ok && (!lz_any || row_pick.value > lz_max)) begin
      lz_any <= 1'b1;
      lz_max <= row_pick.value;
    end
  end

  // INITIALIZER
  logic init_start;
  logic init_finished;
  logic [40:0] c_value[Layers];
  logic signed [7:0] v_value[Layers];
  logic signed [7:0] init_lz;

  logic init_row_read;
  logic [KtLayerW-1:0] init_row_index;

  assign init_start = accept && req.last && row_info.approx;
  assign upper_read = pass_read || init_row_read;
  assign upper_read_row = pass_read ? read_row : init_row_index;
  assign base_read = pass_read;

  // The initializer squares the entries of A' only, so it takes the rows
  // without the conjugates below the diagonal, which keeps the negations
  // off its path.
  kt_sme_step_init u_init (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (init_start),
      .layers    (layers),
      .layer_used(layer_used),
      .per_layer (init_per_layer),
      .alpha     (alpha),
      .row_read  (init_row_read),
      .row_index (init_row_index),
      .row_data  (upper_data),
      .layer_exp (slot_info[load_sel].layer_exp),
      .done      (init_finished),
      .c_value   (c_value),
      .v_value   (v_value),
      .lz        (init_lz)
  );

  // INIT SEQUENCE
  logic [CountW-1:0] wait_count;
  logic signed [ExpW-1:0] shared;  // sz

  assign pass_read = init_state == InitPass;
  assign pass_end = pass_read && pass_row == CountW'(layers) - CountW'(1);
  assign init_done = shift_valid && shift_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_state <= InitIdle;
      wait_count <= '0;
      pass_row <= '0;
    end else begin
      case (init_state)
        InitIdle: begin
          if (accept && req.last) begin
            init_state <= InitWait;
            wait_count <= '0;
          end
        end
        InitWait: begin
          wait_count <= wait_count + CountW'(wait_count != CountW'(LzWait));
          if ((approx && init_finished) || (!approx && wait_count == CountW'(LzWait))) begin
            init_state <= InitPass;
            pass_row <= '0;
          end
        end
        InitPass: begin
          pass_row <= pass_row + 1'b1;
          if (pass_end) begin
            init_state <= InitIdle;
          end
        end
        default: init_state <= InitIdle;
      endcase
    end
  end

  // PASS
  // One row of Z per cycle, in three stages: the reads of the base row and
  // of the row of A' with the shift amounts, the shifts, then the rounding
  // increments and the writes. The row of A' is written into compute's
  // banks at the second stage. The load moves on to the other slot after
  // the first stage of the last row, and the request constants can change
  // at the end of the next cycle, when the first row of a new request is
  // taken, so no stage after the second reads them. The slot is marked full
  // with ze at the second stage of the last row. Its last row of Z lands a
  // cycle later, as compute may read rows of Z below U - 1 for its first
  // group, and the later groups read after that.
  localparam int AmountW = ExpW + 2;

  // one copy of each shift amount per component, for the fan-out
  (* keep *) logic signed [AmountW-1:0] shift_i[Layers];
  (* keep *) logic signed [AmountW-1:0] shift_q[Layers];
  logic [40:0] shift_c;
  logic signed [AmountW-1:0] shift_c_amount;
  kt_part_row_t shift_part;

  assign shared = approx ? ExpW'(init_lz) - ExpW'(17) : ExpW'(lz_max) - ExpW'(17);
  assign pass_exp = approx ? shared : (lz_any ? ExpW'(base_exp) + shared + channel_shift : '0);
  assign read_row = pass_row[KtLayerW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
      pass_write <= 1'b0;
    end else begin
      shift_valid <= pass_read;
      pass_write <= shift_valid;
    end
  end

  // a left shift past 20 leaves nothing inside 18 bits
  always_ff @(posedge clk) begin
    if (pass_read) begin
      shift_row <= read_row;
      shift_sel <= load_sel;
      shift_last <= pass_end;
      for (int j = 0; j < Layers; j++) begin
        logic signed [AmountW-1:0] shift;
        shift = AmountW'(shared) - AmountW'(diff[read_row]) - AmountW'(diff[j]);
        shift_i[j] <= (shift < -AmountW'(20)) ? -AmountW'(20) : shift;
        shift_q[j] <= (shift < -AmountW'(20)) ? -AmountW'(20) : shift;
      end
      shift_c <= c_value[read_row];
      shift_c_amount <= AmountW'(shared) - AmountW'(v_value[read_row]);
    end
  end

  // c_i 2^(v_i - sz) stays below 2^17 by the choice of sz, so the left
  // shift cannot overflow and the value never saturates low.
  always_comb begin
    kt_part_t c_part;
    c_part = round_part(wide_t'({1'b0, shift_c}), int'(shift_c_amount));
    for (int j = 0; j < Layers; j++) begin
      shift_part[j] = '0;
      if (j >= int'(layers)) begin
        shift_part[j] = '0;
      end else if (approx) begin
        if (j == int'(shift_row)) begin
          shift_part[j].i = c_part;
        end
      end else if (lz_any) begin
        shift_part[j].i = round_part(wide_t'(base_data[j].i), int'(shift_i[j]));
        shift_part[j].q = round_part(wide_t'(base_data[j].q), int'(shift_q[j]));
      end
    end
  end

  // Row i of conj(Z) takes the conjugate of the rounded entries at and
  // above the diagonal and the entries below it as they are, since those
  // were rounded from the upper-triangle values.
  kt_part_row_t write_part;

  always_ff @(posedge clk) begin
    if (shift_valid) begin
      write_row <= shift_row;
      write_sel <= shift_sel;
      write_part <= shift_part;
    end
  end

  always_comb begin
    for (int j = 0; j < Layers; j++) begin
      z_write_data[j].i = part_sum(write_part[j].i);
      z_write_data[j].q = part_sum(flip_part(write_part[j].q, j >= int'(write_row)));
    end
  end

  logic unused_info;
  assign unused_info = ^{row_info.base_loaded, row_info.base_failed, req.slot, row_info.gram.mf_exp,
                         row_info.gram.flags};

endmodule
