// Row reader of the Gram result store: rounding of A' and Y rows and the output queue.
module kt_gram_rows
  import kt_pkg::*;
  import kt_gram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,

    // FINISHED BANKS
    input  logic         [GramBanks-1:0]                                   bank_ready,
    input  kt_sc_flags_t [GramBanks-1:0]                                   bank_flags,
    input  logic         [GramBanks-1:0][KtMaxLayers-1:0][KtLayerExpW-1:0] bank_exp,
    input  logic         [GramBanks-1:0][KtMaxLayers-1:0][   KtNoiseW-1:0] bank_noise,
    input  logic         [GramBanks-1:0][KtMaxLayers-1:0][   KtShiftW-1:0] bank_noise_exp,
    input  logic         [GramBanks-1:0][KtMaxLayers-1:0][    KtMantW-1:0] bank_diag,
    input  logic         [GramBanks-1:0][   KtShiftW-1:0]                  bank_mf_exp,
    output logic         [GramBanks-1:0]                                   bank_take,
    output logic         [GramBanks-1:0]                                   bank_release,

    // RESULT STORE READ
    output logic                                               store_en,
    output logic      [GramStoreParts-1:0][GramStoreAddrW-1:0] store_addr,
    input  gram_acc_t [      GramCols-1:0]                     store_data,

    kt_mat_if.src mat
);

  localparam int QueueDepth = 6;
  localparam int QueueCountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic                 valid;
    logic [1:0]           bank;
    logic                 is_mf;
    logic [KtLayerW-1:0]  index;   // layer of an A' row, symbol of a Y row
    logic [GramLineW-1:0] line;
    logic [3:0]           rotate;
    logic                 last;
    logic                 drop;
  } row_t;

  typedef struct packed {
    logic                                    ready;
    kt_sc_flags_t                            flags;
    logic [KtMaxLayers-1:0][KtLayerExpW-1:0] exp;
    logic [KtMaxLayers-1:0][KtNoiseW-1:0]    noise;
    logic [KtMaxLayers-1:0][KtShiftW-1:0]    noise_exp;
    logic [KtMaxLayers-1:0][KtMantW-1:0]     diag;
    logic [KtShiftW-1:0]                     mf_exp;
  } bank_t;

  typedef struct packed {
    logic [1:0]                 bank;
    logic                       is_mf;
    logic [KtLayerW-1:0]        row;
    logic                       last;
    kt_cm18_t [KtMaxLayers-1:0] data;
  } entry_t;

  // ROW SEQUENCE
  // A' row i reads the line that holds its off-diagonal part. The first row
  // of a pair and the middle row sit from column 0 and are rotated by i + 1,
  // the second row of a pair sits at its own columns.
  function automatic row_t describe(input logic [1:0] bank, input logic [4:0] layers,
                                    input logic [4:0] step, input logic drop);
    row_t row;
    logic [4:0] symbol;
    row = '0;
    row.valid = 1'b1;
    row.bank = bank;
    row.drop = drop;
    row.last = step == layers + 5'd11;
    if (step < layers) begin
      row.index = KtLayerW'(step);
      if (step < (layers >> 1)) begin
        row.line   = GramLineW'(step);
        row.rotate = 4'(step + 5'd1);
      end else if (step + 5'd2 <= layers) begin
        row.line = GramLineW'(layers - 5'd2 - step);
      end
    end else begin
      symbol = step - layers;
      row.is_mf = 1'b1;
      row.index = KtLayerW'(symbol);
      row.line = GramLineW'(GramMfLine) + GramLineW'(symbol);
    end
    return row;
  endfunction

  logic [1:0] head;
  logic [4:0] position;
  row_t pending;
  logic issue;
  logic [QueueCountW-1:0] held;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QueueCountW-1:0] queue_count;
  logic queue_push;
  logic queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_pop;
  logic drop_leave;
  bank_t [3:0] banks;
  logic [4:0] head_layers;

  // A 2-bit bank index reads the bank records padded to four entries with
  // zeros, so that simulation and the netlist agree past the third bank.
  always_comb begin
    banks = '0;
    for (int bank = 0; bank < GramBanks; bank++) begin
      banks[bank].ready = bank_ready[bank];
      banks[bank].flags = bank_flags[bank];
      banks[bank].exp = bank_exp[bank];
      banks[bank].noise = bank_noise[bank];
      banks[bank].noise_exp = bank_noise_exp[bank];
      banks[bank].diag = bank_diag[bank];
      banks[bank].mf_exp = bank_mf_exp[bank];
    end
  end

  assign head_layers = banks[head].flags.layers;
  assign issue = pending.valid && (held < QueueCountW'(QueueDepth));

  // A bank is marked taken when its first row starts, because the rows of a
  // dropped subcarrier leave without waiting for the queue and the ring can
  // come back to a bank whose last rows are still queued.
  always_comb begin
    bank_take = '0;
    if (!pending.valid && banks[head].ready) begin
      bank_take[head] = 1'b1;
    end
  end

  row_t pending_next;

  always_comb begin
    pending_next = pending;
    if (!pending.valid) begin
      if (banks[head].ready) begin
        pending_next = describe(head, head_layers, 5'd0, ctx.abort[banks[head].flags.tag]);
      end
    end else if (issue) begin
      if (pending.last) begin
        pending_next = '0;
      end else begin
        pending_next = describe(pending.bank, head_layers, position, pending.drop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      position <= '0;
      pending <= '0;
    end else begin
      pending <= pending_next;
      if (!pending.valid) begin
        if (banks[head].ready) begin
          position <= 5'd1;
        end
      end else if (issue) begin
        if (pending.last) begin
          head <= (head == 2'd2) ? 2'd0 : head + 2'd1;
        end else begin
          position <= position + 5'd1;
        end
      end
    end
  end

  // Rows in flight and in the queue never exceed its depth, so the pipeline never stalls.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + QueueCountW'(issue) - QueueCountW'(queue_pop) - QueueCountW'(drop_leave);
    end
  end

  // The read address is registered with the row it reads, one copy per
  // store part, as the write address is.
  assign store_en = issue;

  for (genvar part = 0; part < GramStoreParts; part++) begin : g_store_addr
    (* keep *) logic [GramStoreAddrW-1:0] addr_copy;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        addr_copy <= '0;
      end else begin
        addr_copy <= GramStoreAddrW'(pending_next.bank * GramLines) + GramStoreAddrW'(pending_next.line);
      end
    end

    assign store_addr[part] = addr_copy;
  end

  // STAGE 1: store data, rotation and shifts
  row_t row1;
  row_t row2;
  // the read address fields are spent by stage 3
  /* verilator lint_off UNUSEDSIGNAL */
  row_t row3;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row1 <= '0;
      row2 <= '0;
      row3 <= '0;
    end else begin
      row1 <= issue ? pending : '0;
      row2 <= row1;
      row3 <= row2;
    end
  end


  logic [KtMaxLayers-1:0] live1;
  logic [KtLayerExpW-1:0] exp1[KtMaxLayers];
  logic signed [KtShiftW-1:0] mf_exp1;

  assign mf_exp1 = banks[row1.bank].mf_exp;

  always_comb begin
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      live1[layer] = (5'(layer) < banks[row1.bank].flags.layers) && !banks[row1.bank].flags.zero_column[layer];
      exp1[layer] = banks[row1.bank].exp[layer];
    end
  end

  gram_acc_t value2[GramCols];
  logic [GramShiftW-1:0] shift2[GramCols];
  logic [GramCols-1:0] keep2;
  logic [KtMantW-1:0] diag2;

  always_ff @(posedge clk) begin
    for (int column = 0; column < GramCols; column++) begin
      logic signed [9:0] mf_shift;
      value2[column] <= store_data[4'(column)-row1.rotate];
      if (row1.is_mf) begin
        mf_shift = 10'(exp1[column]) + 10'(mf_exp1) + 10'(17);
        if (mf_shift < 0) begin
          // every component of such a layer is zero, so any shift gives 0
          shift2[column] <= '0;
        end else begin
          shift2[column] <= GramShiftW'(mf_shift);
        end
        keep2[column] <= live1[column];
      end else begin
        shift2[column] <= GramShiftW'(exp1[row1.index]) + GramShiftW'(exp1[column]);
        keep2[column]  <= (KtLayerW'(column) > row1.index) && live1[column] && live1[row1.index];
      end
    end
    diag2 <= banks[row1.bank].diag[row1.index];
  end

  // STAGE 2: first rounding step
  logic signed [GramZW-1:0] z_i3[GramCols];
  logic signed [GramZW-1:0] z_q3[GramCols];
  logic [GramCols-1:0] keep3;
  logic [KtMantW-1:0] diag3;

  always_ff @(posedge clk) begin
    for (int column = 0; column < GramCols; column++) begin
      z_i3[column] <= gram_shift(value2[column].i, shift2[column]);
      z_q3[column] <= gram_shift(value2[column].q, shift2[column]);
    end
    keep3 <= keep2;
    diag3 <= diag2;
  end

  // STAGE 3: saturation and the diagonal
  entry_t entry3;

  always_comb begin
    entry3.bank  = row3.bank;
    entry3.is_mf = row3.is_mf;
    entry3.row   = row3.index;
    entry3.last  = row3.last;
    for (int column = 0; column < GramCols; column++) begin
      if (!row3.is_mf && KtLayerW'(column) == row3.index) begin
        entry3.data[column].i = diag3;
        entry3.data[column].q = '0;
      end else if (keep3[column]) begin
        entry3.data[column].i = gram_sat18(z_i3[column]);
        entry3.data[column].q = gram_sat18(z_q3[column]);
      end else begin
        entry3.data[column] = '0;
      end
    end
  end

  assign queue_push = row3.valid && !row3.drop;
  assign drop_leave = row3.valid && row3.drop;

  // OUTPUT QUEUE
  entry_t entry_out;
  logic   queue_valid;

  kt_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QueueDepth),
      .FLOP_MAX_BITS($bits(entry_t) * QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (entry3),
      .out_valid(queue_valid),
      .out_ready(mat.ready),
      .out_data (entry_out),
      .count    (queue_count)
  );

  assign queue_pop = queue_valid && mat.ready;

  kt_gram_info_t info_out;

  always_comb begin
    info_out.flags = banks[entry_out.bank].flags;
    info_out.layer_exp = banks[entry_out.bank].exp;
    info_out.noise = banks[entry_out.bank].noise;
    info_out.noise_exp = banks[entry_out.bank].noise_exp;
    info_out.mf_exp = banks[entry_out.bank].mf_exp;
  end

  assign mat.valid = queue_valid;
  assign mat.info  = info_out;
  assign mat.slot  = '0;
  assign mat.is_mf = entry_out.is_mf;
  assign mat.row   = entry_out.row;
  assign mat.last  = entry_out.last;
  assign mat.data  = entry_out.data;

  // BANK RELEASE
  always_comb begin
    bank_release = '0;
    if (queue_pop && entry_out.last) begin
      bank_release[entry_out.bank] = 1'b1;
    end
    if (drop_leave && row3.last) begin
      bank_release[row3.bank] = 1'b1;
    end
  end

endmodule
