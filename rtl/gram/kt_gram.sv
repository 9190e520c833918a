// Gram and matched-filter array with regularization and layer scaling, one subcarrier at a time.
module kt_gram
  import kt_pkg::*;
  import kt_gram_pkg::*;
#(
    parameter int Lanes = 256
) (
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,
    kt_sc_if.dst   sc,
    kt_mat_if.src  mat,

    output logic [KtTags-1:0] busy_tag
);

  localparam int Groups = Lanes / 16;
  localparam int LanesLog2 = $clog2(Lanes);

  if (Lanes != 64 && Lanes != 128 && Lanes != 256) begin : g_bad_lanes
    $error("kt_gram: Lanes must be 64, 128 or 256");
  end

  // antennas 16, 32 or 64 from bits 6:5 of the antenna count
  function automatic logic [1:0] size_code(input logic [1:0] antennas_high);
    if (antennas_high[1]) begin
      return 2'd2;
    end
    return antennas_high[0] ? 2'd1 : 2'd0;
  endfunction

  // OPERAND BANKS
  logic [1:0] operand_busy;  // first beat taken
  logic [1:0] operand_full;  // last beat taken
  kt_sc_flags_t [1:0] operand_flags;
  logic [1:0][1:0] operand_size;
  logic fill_bank;
  logic accept;
  logic [1:0] beat_size;

  assign sc.ready = !operand_full[fill_bank];
  assign accept = sc.valid && sc.ready;
  assign beat_size = size_code(ctx.ctx[sc.flags.tag].antennas[6:5]);

  // ISSUE SEQUENCE
  // Per subcarrier: one diagonal line, floor(U/2) off-diagonal lines and 12
  // matched-filter lines, each cut into chunks of g = Lanes / B columns.
  gram_kind_e kind;
  logic issue_active;
  logic issue_bank;
  logic [GramLineW-1:0] line;
  logic [3:0] chunk;
  logic [4:0] layers;
  logic [1:0] size;
  logic [2:0] groups_log2;
  logic [1:0] result_bank;
  logic [4:0] width;
  logic line_last;
  logic sc_last;
  logic issue_end;
  logic start;
  logic start_bank;

  logic [GramBanks-1:0] bank_busy;
  logic [GramBanks-1:0] bank_ready;
  logic [GramBanks-1:0] bank_take;
  logic [GramBanks-1:0] bank_release;
  logic [1:0] bank_tail;
  logic [3:0] bank_busy_padded;  // a bank past the third counts as busy

  always_comb begin
    case (kind)
      GRAM_OFF: width = (5'(line) < ((layers - 5'd1) >> 1)) ? layers : layers >> 1;
      default:  width = layers;
    endcase
  end

  assign line_last = chunk == 4'((width - 5'd1) >> groups_log2);
  assign sc_last = (kind == GRAM_MF) && (line == GramLineW'(KtSymbols - 1)) && line_last;
  assign issue_end = issue_active && sc_last;
  assign start_bank = issue_active ? !issue_bank : issue_bank;

  always_comb begin
    bank_busy_padded = '1;
    bank_busy_padded[GramBanks-1:0] = bank_busy;
  end

  assign start = (!issue_active || issue_end) && operand_full[start_bank] && !bank_busy_padded[bank_tail];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_bank <= 1'b0;
      kind <= GRAM_DIAG;
      line <= '0;
      chunk <= '0;
      layers <= 5'd1;
      size <= '0;
      groups_log2 <= '0;
      result_bank <= '0;
    end else begin
      if (start) begin
        issue_active <= 1'b1;
        issue_bank <= start_bank;
        kind <= GRAM_DIAG;
        line <= '0;
        chunk <= '0;
        layers <= operand_flags[start_bank].layers;
        size <= operand_size[start_bank];
        groups_log2 <= 3'(LanesLog2 - 4) - 3'(operand_size[start_bank]);
        result_bank <= bank_tail;
      end else if (issue_end) begin
        issue_active <= 1'b0;
        issue_bank   <= !issue_bank;
      end else if (issue_active) begin
        if (!line_last) begin
          chunk <= chunk + 4'd1;
        end else begin
          chunk <= '0;
          case (kind)
            GRAM_DIAG: begin
              kind <= (layers > 5'd1) ? GRAM_OFF : GRAM_MF;
              line <= '0;
            end
            GRAM_OFF: begin
              if (5'(line) + 5'd1 == (layers >> 1)) begin
                kind <= GRAM_MF;
                line <= '0;
              end else begin
                line <= line + GramLineW'(1);
              end
            end
            default: line <= line + GramLineW'(1);
          endcase
        end
      end
    end
  end

  // OPERAND SELECT PER GROUP
  gram_token_t issue_token;
  logic [Groups-1:0][3:0] issue_left;
  logic [Groups-1:0][GramSelW-1:0] issue_right;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_token <= '0;
    end else begin
      issue_token.valid <= issue_active;
      issue_token.kind <= kind;
      issue_token.line <= line;
      issue_token.chunk <= chunk;
      issue_token.line_last <= line_last;
      issue_token.sc_last <= sc_last;
      issue_token.bank <= result_bank;
      issue_token.operand <= issue_bank;
      issue_token.size <= size;
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : g_group
    logic [4:0] column;
    logic [4:0] first_width;  // columns of the first row of an off-diagonal line

    assign column = 5'({chunk, 4'd0} >> (3'd4 - groups_log2)) + 5'(group);
    assign first_width = layers - 5'd1 - 5'(line);

    always_ff @(posedge clk) begin
      case (kind)
        GRAM_DIAG: begin
          issue_left[group]  <= 4'(column);
          issue_right[group] <= GramSelW'(4'(column));
        end
        GRAM_OFF: begin
          if (column < first_width) begin
            issue_left[group]  <= 4'(line);
            issue_right[group] <= GramSelW'(4'(5'(line) + 5'd1 + column));
          end else begin
            issue_left[group]  <= 4'(layers - 5'd2 - 5'(line));
            issue_right[group] <= GramSelW'(4'(column));
          end
        end
        default: begin
          issue_left[group]  <= 4'(column);
          issue_right[group] <= GramSelW'(KtMaxLayers) + GramSelW'(line);
        end
      endcase
    end
  end

  // OPERAND BANK STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_busy <= '0;
      operand_full <= '0;
      fill_bank <= 1'b0;
    end else begin
      if (accept) begin
        operand_busy[fill_bank] <= 1'b1;
        if (sc.last) begin
          operand_full[fill_bank] <= 1'b1;
          fill_bank <= !fill_bank;
        end
      end
      if (issue_end) begin
        operand_busy[issue_bank] <= 1'b0;
        operand_full[issue_bank] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !operand_busy[fill_bank]) begin
      operand_flags[fill_bank] <= sc.flags;
      operand_size[fill_bank]  <= beat_size;
    end
  end

  // RESULT BANKS
  // A bank is taken when its subcarrier starts to issue and returns when its
  // last row leaves the output queue.
  kt_sc_flags_t [GramBanks-1:0] bank_flags;
  logic [GramBanks-1:0][37:0] bank_nq;
  logic [GramBanks-1:0][KtMaxLayers-1:0][KtLayerExpW-1:0] bank_exp;
  logic [GramBanks-1:0][KtMaxLayers-1:0][KtNoiseW-1:0] bank_noise;
  logic [GramBanks-1:0][KtMaxLayers-1:0][KtShiftW-1:0] bank_noise_exp;
  logic [GramBanks-1:0][KtMaxLayers-1:0][KtMantW-1:0] bank_diag;
  logic [GramBanks-1:0][KtShiftW-1:0] bank_mf_exp;

  logic done_valid;
  logic [1:0] done_bank;
  logic [KtMaxLayers-1:0][KtLayerExpW-1:0] done_exp;
  logic [KtMaxLayers-1:0][KtNoiseW-1:0] done_noise;
  logic [KtMaxLayers-1:0][KtShiftW-1:0] done_noise_exp;
  logic signed [KtMaxLayers-1:0][KtMantW-1:0] done_diag;
  logic signed [KtShiftW-1:0] done_mf_exp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy  <= '0;
      bank_ready <= '0;
      bank_tail  <= '0;
    end else begin
      for (int bank = 0; bank < GramBanks; bank++) begin
        if (bank_release[bank]) begin
          bank_busy[bank] <= 1'b0;
        end
        if (bank_take[bank]) begin
          bank_ready[bank] <= 1'b0;
        end
      end
      if (start) begin
        bank_busy[bank_tail] <= 1'b1;
        bank_tail <= (bank_tail == 2'd2) ? 2'd0 : bank_tail + 2'd1;
      end
      if (done_valid) begin
        bank_ready[done_bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bank_flags[bank_tail] <= operand_flags[start_bank];
    end
    if (done_valid) begin
      bank_exp[done_bank] <= done_exp;
      bank_noise[done_bank] <= done_noise;
      bank_noise_exp[done_bank] <= done_noise_exp;
      bank_diag[done_bank] <= done_diag;
      bank_mf_exp[done_bank] <= done_mf_exp;
    end
  end

  // NOISE ALIGNMENT
  // nq = usat(rnd(n0m, -(n0e + 2 eH)), 38), formed in two cycles after the
  // start. The finish stage reads it many cycles later.
  logic noise_valid;
  logic [1:0] noise_bank;
  logic [15:0] noise_mant;
  logic signed [8:0] noise_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise_valid <= 1'b0;
    end else begin
      noise_valid <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      noise_bank <= bank_tail;
      noise_mant <= ctx.ctx[operand_flags[start_bank].tag].n0_mant;
      noise_shift <= 9'(ctx.ctx[operand_flags[start_bank].tag].n0_exp) +
          9'({operand_flags[start_bank].exp_h, 1'b0});
    end
  end

  always_ff @(posedge clk) begin
    if (noise_valid) begin
      if (noise_shift >= 9'sd0) begin
        if (noise_mant == '0) begin
          bank_nq[noise_bank] <= '0;
        end else if (noise_shift > 9'sd37) begin
          bank_nq[noise_bank] <= '1;
        end else begin
          logic [53:0] scaled;
          scaled = 54'(noise_mant) << noise_shift[5:0];
          bank_nq[noise_bank] <= (scaled[53:38] != '0) ? '1 : scaled[37:0];
        end
      end else if (noise_shift < -9'sd16) begin
        bank_nq[noise_bank] <= '0;
      end else begin
        logic [ 4:0] right;
        logic [16:0] halved;
        right  = 5'(-noise_shift - 9'sd1);
        halved = (17'(noise_mant) >> right) + 17'd1;
        bank_nq[noise_bank] <= 38'(halved >> 1);
      end
    end
  end

  // DATAPATH
  gram_token_t next_token;
  gram_token_t sum_token;
  gram_acc_t [Groups-1:0] sum_value;
  logic [Groups-1:0][5:0] sum_bits;
  logic [Groups-1:0] sum_nonzero;

  kt_gram_array #(
      .Lanes(Lanes)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_en   (accept),
      .write_bank (fill_bank),
      .write_size (beat_size),
      .write_pair (sc.pair),
      .write_h    (sc.h),
      .write_y    (sc.y),
      .issue_token(issue_token),
      .issue_left (issue_left),
      .issue_right(issue_right),
      .next_token (next_token),
      .sum_token  (sum_token),
      .sum_value  (sum_value),
      .sum_bits   (sum_bits),
      .sum_nonzero(sum_nonzero)
  );

  logic store_write_en;
  logic [GramStoreParts-1:0][GramStoreAddrW-1:0] store_write_addr;
  gram_acc_t [GramCols-1:0] store_write_data;
  logic store_read_en;
  logic [GramStoreParts-1:0][GramStoreAddrW-1:0] store_read_addr;
  gram_acc_t [GramCols-1:0] store_read_data;

  kt_gram_scale #(
      .Lanes(Lanes)
  ) u_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .next_token    (next_token),
      .sum_token     (sum_token),
      .sum_value     (sum_value),
      .sum_bits      (sum_bits),
      .sum_nonzero   (sum_nonzero),
      .bank_flags    (bank_flags),
      .bank_nq       (bank_nq),
      .store_en      (store_write_en),
      .store_addr    (store_write_addr),
      .store_data    (store_write_data),
      .done_valid    (done_valid),
      .done_bank     (done_bank),
      .done_exp      (done_exp),
      .done_noise    (done_noise),
      .done_noise_exp(done_noise_exp),
      .done_diag     (done_diag),
      .done_mf_exp   (done_mf_exp)
  );

  // The store is split by columns so that each part takes its own copy of
  // the write address. Every part still fills whole 64-bit macros.
  localparam int PartCols = GramCols / GramStoreParts;

  for (genvar part = 0; part < GramStoreParts; part++) begin : g_store
    gram_acc_t [PartCols-1:0] part_read_data;

    kt_ram_1r1w #(
        .WIDTH($bits(gram_acc_t) * PartCols),
        .DEPTH(GramStoreDepth)
    ) u_store (
        .clk    (clk),
        .rd_en  (store_read_en),
        .rd_addr(store_read_addr[part]),
        .rd_data(part_read_data),
        .wr_en  (store_write_en),
        .wr_addr(store_write_addr[part]),
        .wr_data(store_write_data[part*PartCols+:PartCols])
    );

    assign store_read_data[part*PartCols+:PartCols] = part_read_data;
  end

  kt_gram_rows u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (ctx),
      .bank_ready    (bank_ready),
      .bank_flags    (bank_flags),
      .bank_exp      (bank_exp),
      .bank_noise    (bank_noise),
      .bank_noise_exp(bank_noise_exp),
      .bank_diag     (bank_diag),
      .bank_mf_exp   (bank_mf_exp),
      .bank_take     (bank_take),
      .bank_release  (bank_release),
      .store_en      (store_read_en),
      .store_addr    (store_read_addr),
      .store_data    (store_read_data),
      .mat           (mat)
  );

  // BUSY
  always_comb begin
    busy_tag = '0;
    for (int bank = 0; bank < 2; bank++) begin
      if (operand_busy[bank]) begin
        busy_tag[operand_flags[bank].tag] = 1'b1;
      end
    end
    for (int bank = 0; bank < GramBanks; bank++) begin
      if (bank_busy[bank]) begin
        busy_tag[bank_flags[bank].tag] = 1'b1;
      end
    end
  end

endmodule
