// Descriptor decode and field checks, three register stages.
module kt_desc_check
  import kt_pkg::*;
#(
    parameter int DescWords   = 32,    // bytes 0x00 to 0x7F
    parameter bit HasIdft     = 1'b0,
    parameter bit HasPrecoder = 1'b0,
    parameter bit HasAdaptive = 1'b0,
    parameter bit HasApprox   = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic [ DescWords-1:0][31:0] in_words,
    input logic [KtRingIdxW-1:0]       in_ring_index,

    output logic    out_valid,
    output kt_ctx_t out_ctx
);

  localparam int MaxDftsRb = 270;

  // 5-smooth RB counts up to 270
  function automatic logic [511:0] smooth_table();
    logic [511:0] table_bits;
    table_bits = '0;
    for (int count = 1; count <= MaxDftsRb; count++) begin
      int rest;
      rest = count;
      while (rest % 2 == 0) rest = rest / 2;
      while (rest % 3 == 0) rest = rest / 3;
      while (rest % 5 == 0) rest = rest / 5;
      table_bits[count] = (rest == 1);
    end
    return table_bits;
  endfunction

  localparam logic [511:0] SmoothRb = smooth_table();

  // STAGE 1: DECODE
  logic                           s1_valid;
  kt_ctx_t                        s1_ctx;
  logic    [          31:18]      s1_cfg_high;
  logic    [KtMaxLayers-1:0][3:0] s1_mod_codes;
  logic    [KtMaxLayers-1:0]      s1_layer_mask;
  logic    [            1:0]      s1_antenna_code;
  logic    [            1:0]      s1_mode_code;
  logic    [            3:0]      s1_qmax;
  logic    [           17:0]      s1_rb144;

  kt_ctx_t                        decoded;
  logic    [KtMaxLayers-1:0][3:0] mod_codes;
  logic    [KtMaxLayers-1:0]      layer_mask;
  logic    [            3:0]      qmax;

  always_comb begin
    decoded = '0;
    decoded.job_id = in_words[1];
    decoded.ring_index = in_ring_index;
    decoded.layers = in_words[0][4:0];
    unique case (in_words[0][6:5])
      2'd0: decoded.antennas = 7'd16;
      2'd1: decoded.antennas = 7'd32;
      default: decoded.antennas = 7'd64;
    endcase
    decoded.mode = kt_mode_e'(in_words[0][9:8]);
    decoded.spacing = in_words[0][13:10];
    decoded.neumann_terms = in_words[0][15:14];
    decoded.init_per_layer = in_words[0][16];
    decoded.precoder_en = in_words[0][17];
    decoded.rb_first = in_words[2][8:0];
    decoded.rb_count = in_words[2][24:16];
    decoded.n0_mant = in_words[3][15:0];
    decoded.n0_exp = in_words[3][23:16];
    decoded.tau = in_words[4][15:0];
    decoded.llr_scale = in_words[5][15:0];
    decoded.dfts = in_words[8][15:0];
    decoded.alpha = in_words[9][15:0];
    decoded.smp_addr = {in_words[11][7:0], in_words[10]};
    decoded.smp_stride = in_words[12];
    decoded.chn_addr = {in_words[15][7:0], in_words[14]};
    decoded.chn_stride = in_words[16];
    decoded.llr_addr = {in_words[19][7:0], in_words[18]};
    decoded.llr_stride = in_words[20];
    decoded.fault_addr = {in_words[23][7:0], in_words[22]};
    decoded.status_addr = {in_words[25][7:0], in_words[24][31:6], 6'h00};
    decoded.scratch_addr = {in_words[27][7:0], in_words[26]};
    decoded.precoder_addr = {in_words[31][7:0], in_words[30]};
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      mod_codes[layer] = in_words[6+layer/8][4*(layer%8)+:4];
      decoded.modulation[layer] = mod_codes[layer][1:0];
      layer_mask[layer] = (layer < int'(in_words[0][4:0]));
    end
  end

  // largest Qm over the active layers
  always_comb begin
    qmax = 4'd2;
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      if (layer_mask[layer] && (mod_codes[layer][1:0] == 2'd3)) qmax = 4'd8;
      else if (layer_mask[layer] && (mod_codes[layer][1:0] == 2'd2) && (qmax < 4'd6)) qmax = 4'd6;
      else if (layer_mask[layer] && (mod_codes[layer][1:0] == 2'd1) && (qmax < 4'd4)) qmax = 4'd4;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_ctx <= decoded;
      s1_cfg_high <= in_words[0][31:18];
      s1_mod_codes <= mod_codes;
      s1_layer_mask <= layer_mask;
      s1_antenna_code <= in_words[0][6:5];
      s1_mode_code <= in_words[0][9:8];
      s1_qmax <= qmax;
      s1_rb144 <= {5'h0, in_words[2][24:16], 4'h0} + {2'h0, in_words[2][24:16], 7'h0};
    end
  end

  // STAGE 2: CHECKS
  localparam int Checks = 13;

  logic               s2_valid;
  kt_ctx_t            s2_ctx;
  logic    [Checks:1] s2_fail;
  logic               s2_unsupported;

  logic    [Checks:1] fail;
  logic    [    20:0] llr_min_stride;
  logic               bad_modulation;
  logic               bad_dfts_length;
  logic               any_dfts;
  logic               spacing_ok;

  always_comb begin
    unique case (s1_qmax)
      4'd2: llr_min_stride = {2'h0, s1_rb144, 1'b0};
      4'd4: llr_min_stride = {1'h0, s1_rb144, 2'b0};
      4'd6: llr_min_stride = {1'h0, s1_rb144, 2'b0} + {2'h0, s1_rb144, 1'b0};
      default: llr_min_stride = {s1_rb144, 3'b0};
    endcase

    bad_modulation = 1'b0;
    any_dfts = 1'b0;
    for (int layer = 0; layer < KtMaxLayers; layer++) begin
      if (s1_layer_mask[layer] && (s1_mod_codes[layer][3:2] != 2'b00)) bad_modulation = 1'b1;
      if (s1_layer_mask[layer] && s1_ctx.dfts[layer]) any_dfts = 1'b1;
    end
    bad_dfts_length = any_dfts && ((s1_ctx.rb_count > MaxDftsRb[KtRbW-1:0]) || !SmoothRb[s1_ctx.rb_count]);

    unique case (s1_ctx.spacing)
      4'd1, 4'd2, 4'd3, 4'd4, 4'd6, 4'd12: spacing_ok = 1'b1;
      default: spacing_ok = 1'b0;
    endcase

    fail[1] = (s1_cfg_high != '0);
    fail[2] = (s1_antenna_code == 2'd3);
    fail[3] = (s1_ctx.layers == '0) || (s1_ctx.layers > 5'd16) ||
        ({2'b00, s1_ctx.layers} > s1_ctx.antennas);
    fail[4] = (s1_mode_code == 2'd3);
    fail[5] = (s1_ctx.mode == KT_MODE_ADAPTIVE) && !spacing_ok;
    fail[6] = (s1_ctx.mode == KT_MODE_APPROX) && (s1_ctx.neumann_terms == 2'd0);
    fail[7] = (s1_ctx.rb_count == '0) || (s1_ctx.rb_count > KtMaxRb[KtRbW-1:0]) ||
        ({1'b0, s1_ctx.rb_first} + {1'b0, s1_ctx.rb_count} > KtMaxRb[KtRbW:0]);
    fail[8] = bad_modulation;
    fail[9] = bad_dfts_length;
    fail[10] = (s1_ctx.smp_addr[6:0] != '0) || (s1_ctx.smp_stride[6:0] != '0);
    fail[11] = (s1_ctx.chn_addr[5:0] != '0) || (s1_ctx.chn_stride[5:0] != '0);
    fail[12] = (s1_ctx.llr_addr[5:0] != '0) || (s1_ctx.llr_stride[5:0] != '0) ||
        (s1_ctx.llr_stride < {11'h0, llr_min_stride});
    fail[13] = (s1_ctx.fault_addr[5:0] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_ctx <= s1_ctx;
      s2_fail <= fail;
      s2_unsupported <= (any_dfts && !HasIdft) || (s1_ctx.precoder_en && !HasPrecoder) ||
          ((s1_ctx.mode == KT_MODE_ADAPTIVE) && !HasAdaptive) || ((s1_ctx.mode == KT_MODE_APPROX) && !HasApprox);
    end
  end

  // STAGE 3: FIRST FAILING CHECK
  logic [7:0] first_fail;

  always_comb begin
    first_fail = '0;
    for (int check = Checks; check >= 1; check--) begin
      if (s2_fail[check]) first_fail = 8'(check);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_ctx <= s2_ctx;
      if (first_fail != '0) begin
        out_ctx.early_code   <= KT_CODE_BAD_DESCRIPTOR;
        out_ctx.early_detail <= first_fail;
      end else if (s2_unsupported) begin
        out_ctx.early_code   <= KT_CODE_UNSUPPORTED;
        out_ctx.early_detail <= '0;
      end else begin
        out_ctx.early_code   <= KT_CODE_OK;
        out_ctx.early_detail <= '0;
      end
    end
  end

endmodule
