// Drain side of the LLR gather: one write request and its beats per run of a group.
module kt_pack_drain
  import kt_pkg::*;
  import kt_pack_pkg::*;
#(
    parameter bit HasIdft = 1'b1
) (
    input logic clk,
    input logic rst_n,

    kt_ctx_if.user ctx,

    // FULL GROUPS
    input  logic           group_valid,
    input  kt_pack_group_t group,
    output logic           group_release,

    // BANK READS
    output logic                                                        bank_re,
    output logic                                                        bank_half,
    output logic [PackBankAddrW-1:0]                                    bank_addr,
    input  logic [              1:0][KtLanesPerBeat-1:0][PackWordW-1:0] bank_rdata,

    // RUN REQUESTS
    output logic                run_valid,
    output logic [  KtTagW-1:0] run_tag,
    output logic [ KtAddrW-1:0] run_addr,
    output logic [KtBeatsW-1:0] run_beats,
    output logic                run_scratch,  // x~ of a DFT-s-OFDM layer
    input  logic                run_take,

    // DATA BEATS
    output logic                    data_valid,
    output logic [   KtWrDataW-1:0] data,
    output logic [PackGranules-1:0] data_granules,
    output logic                    data_last,
    input  logic                    data_pop
);

  localparam int Lanes = KtLanesPerBeat;
  localparam int RunDepth = 2;
  localparam int DataDepth = 4;
  localparam int DataCountW = $clog2(DataDepth + 1);
  localparam int BeatSumW = PackRunBytesW + 1;

  typedef struct packed {
    logic [KtTagW-1:0]        tag;
    logic                     half;
    logic [KtAddrW-1:0]       addr;        // first line
    logic [KtBeatsW-1:0]      beats;
    logic                     scratch;
    logic [2:0]               granule;     // first granule within the first line
    kt_mod_e                  modulation;
    logic [1:0]               rotate;      // layer mod 4
    logic [PackBankAddrW-1:0] word;
    logic [PackRunWordsW-1:0] reads;
  } run_t;

  // what the reader keeps of a run once its request has left
  typedef struct packed {
    logic                     half;
    logic [2:0]               granule;
    kt_mod_e                  modulation;
    logic [1:0]               rotate;
    logic [PackBankAddrW-1:0] word;
    logic [PackRunWordsW-1:0] reads;
  } read_t;

  typedef struct packed {
    logic [KtWrDataW-1:0]    data;
    logic [PackGranules-1:0] granules;
    logic                    last;
  } beat_t;

  typedef enum logic [2:0] {
    GenIdle,
    GenOffset,
    GenAddr,
    GenBeats,
    GenPush,
    GenFlush
  } gen_state_e;

  // RUN GENERATOR
  // One run takes four cycles here and at least four in the reader, so the
  // generator never limits the drain. The scratch row of a DFT-s-OFDM layer is
  // laid out like an LLR row of 4 bytes per RE, so it is packed as 16QAM.
  gen_state_e                     gen_state_q;
  logic       [       KtTagW-1:0] tag_q;
  logic                           half_q;
  logic       [ PackGroupRbW-1:0] rbs_q;
  logic       [              4:0] layers_q;
  logic       [PackRunWordsW-1:0] run_words_q;
  logic       [     KtLayerW-1:0] layer_q;
  logic       [    KtSymbolW-1:0] symbol_q;
  logic       [      KtAddrW-1:0] layer_addr_q;
  logic       [      KtAddrW-1:0] scratch_addr_q;  // row of the layer in scratch
  logic       [             18:0] scratch_step_q;  // 576 N
  logic                           scratch_q;
  logic       [             15:0] sc_offset_q;  // 12 (N t + first RB of the group)
  logic       [        KtScW-1:0] sc_step_q;  // 12 N
  logic       [PackBankAddrW-1:0] word_q;
  kt_mod_e                        mod_q;
  logic       [             18:0] byte_offset_q;
  logic       [PackRunBytesW-1:0] length_q;
  logic       [PackRunWordsW-1:0] reads_q;
  logic       [      KtAddrW-1:0] start_q;
  logic       [     KtBeatsW-1:0] beats_q;

  logic                           run_push;
  logic                           run_push_ready;
  logic                           last_run;
  logic                           drained;
  run_t                           run_new;


  logic                           layer_scratch;
  kt_mod_e                        layer_mod;

  assign layer_scratch = HasIdft && ctx.ctx[tag_q].dfts[layer_q];
  assign layer_mod = layer_scratch ? KT_MOD_QAM16 : kt_mod_e'(ctx.ctx[tag_q].modulation[layer_q]);
  assign last_run = (symbol_q == 4'(KtSymbols - 1)) && ({1'b0, layer_q} == layers_q - 5'd1);
  assign run_push = (gen_state_q == GenPush) && !ctx.abort[tag_q] && run_push_ready;
  assign group_release = (gen_state_q == GenFlush) && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_state_q <= GenIdle;
    end else begin
      unique case (gen_state_q)
        GenIdle:   if (group_valid) gen_state_q <= GenOffset;
        GenOffset: gen_state_q <= GenAddr;
        GenAddr:   gen_state_q <= GenBeats;
        GenBeats:  gen_state_q <= GenPush;
        GenPush: begin
          if (ctx.abort[tag_q] || (run_push && last_run)) begin
            gen_state_q <= GenFlush;
          end else if (run_push) begin
            gen_state_q <= GenOffset;
          end
        end
        GenFlush:  if (drained) gen_state_q <= GenIdle;
        default:   gen_state_q <= GenIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
      half_q <= 1'b0;
      rbs_q <= '0;
      layers_q <= '0;
      run_words_q <= '0;
      layer_q <= '0;
      symbol_q <= '0;
      layer_addr_q <= '0;
      scratch_addr_q <= '0;
      scratch_step_q <= '0;
      scratch_q <= 1'b0;
      sc_offset_q <= '0;
      sc_step_q <= '0;
      word_q <= '0;
      mod_q <= KT_MOD_QPSK;
      byte_offset_q <= '0;
      length_q <= '0;
      reads_q <= '0;
      start_q <= '0;
      beats_q <= '0;
    end else begin
      unique case (gen_state_q)
        GenIdle:
        if (group_valid) begin
          tag_q <= group.tag;
          half_q <= group.half;
          rbs_q <= group.rbs;
          layers_q <= group.layers;
          run_words_q <= group.run_words;
          layer_q <= '0;
          symbol_q <= '0;
          layer_addr_q <= ctx.ctx[group.tag].llr_addr;
          scratch_addr_q <= {ctx.ctx[group.tag].scratch_addr[KtAddrW-1:6], 6'd0};
          scratch_step_q <= 19'({ctx.ctx[group.tag].rb_count, 9'd0}) +
            19'({ctx.ctx[group.tag].rb_count, 6'd0});
          sc_offset_q <= 16'({group.rb_base, 3'b000}) + 16'({group.rb_base, 2'b00});
          sc_step_q <= KtScW'({ctx.ctx[group.tag].rb_count, 3'b000}) +
            KtScW'({ctx.ctx[group.tag].rb_count, 2'b00});
          word_q <= '0;
        end
        GenOffset: begin
          mod_q     <= layer_mod;
          scratch_q <= layer_scratch;
          reads_q   <= PackRunWordsW'({rbs_q, 1'b0}) + PackRunWordsW'(rbs_q);
          unique case (layer_mod)
            KT_MOD_QPSK: begin
              byte_offset_q <= 19'({sc_offset_q, 1'b0});
              length_q <= PackRunBytesW'({rbs_q, 4'b0000}) + PackRunBytesW'({rbs_q, 3'b000});
            end
            KT_MOD_QAM16: begin
              byte_offset_q <= 19'({sc_offset_q, 2'b00});
              length_q <= PackRunBytesW'({rbs_q, 5'b00000}) + PackRunBytesW'({rbs_q, 4'b0000});
            end
            KT_MOD_QAM64: begin
              byte_offset_q <= 19'({sc_offset_q, 2'b00}) + 19'({sc_offset_q, 1'b0});
              length_q <= PackRunBytesW'({rbs_q, 6'b000000}) + PackRunBytesW'({rbs_q, 3'b000});
            end
            default: begin
              byte_offset_q <= 19'({sc_offset_q, 3'b000});
              length_q <= PackRunBytesW'({rbs_q, 6'b000000}) + PackRunBytesW'({rbs_q, 5'b00000});
            end
          endcase
        end
        GenAddr:  start_q <= (scratch_q ? scratch_addr_q : layer_addr_q) + KtAddrW'(byte_offset_q);
        GenBeats:
        beats_q <= KtBeatsW'((BeatSumW'(start_q[5:0]) + BeatSumW'(length_q) + BeatSumW'(63)) >> 6);
        GenPush: begin
          if (run_push) begin
            word_q <= word_q + PackBankAddrW'(run_words_q);
            if ({1'b0, layer_q} == layers_q - 5'd1) begin
              layer_q <= '0;
              symbol_q <= symbol_q + 1'b1;
              layer_addr_q <= ctx.ctx[tag_q].llr_addr;
              scratch_addr_q <= {ctx.ctx[tag_q].scratch_addr[KtAddrW-1:6], 6'd0};
              sc_offset_q <= sc_offset_q + 16'(sc_step_q);
            end else begin
              layer_q <= layer_q + 1'b1;
              layer_addr_q <= layer_addr_q + KtAddrW'(ctx.ctx[tag_q].llr_stride);
              scratch_addr_q <= scratch_addr_q + KtAddrW'(scratch_step_q);
            end
          end
        end
        default:  ;
      endcase
    end
  end

  assign run_new = '{
          tag: tag_q,
          half: half_q,
          addr: {start_q[KtAddrW-1:6], 6'd0},
          beats: beats_q,
          scratch: scratch_q,
          granule: start_q[5:3],
          modulation: mod_q,
          rotate: layer_q[1:0],
          word: word_q,
          reads: reads_q
      };

  // RUN QUEUES
  // A run moves to the read queue when its request is taken, so every request
  // that leaves gets all of its beats. Runs of an aborted job still waiting for
  // their request are dropped.
  logic run_head_valid;
  run_t run_head;
  logic run_head_drop;
  logic read_push_ready;
  logic read_valid;
  logic read_pop;
  read_t read_run;
  read_t read_new;
  logic [$clog2(RunDepth+1)-1:0] run_count;
  logic [$clog2(RunDepth+1)-1:0] read_count;

  assign run_head_drop = run_head_valid && ctx.abort[run_head.tag];
  assign run_valid = run_head_valid && !ctx.abort[run_head.tag] && read_push_ready;
  assign run_tag = run_head.tag;
  assign run_addr = run_head.addr;
  assign run_beats = run_head.beats;
  assign run_scratch = run_head.scratch;

  kt_fifo #(
      .WIDTH($bits(run_t)),
      .DEPTH(RunDepth)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_push),
      .in_ready (run_push_ready),
      .in_data  (run_new),
      .out_valid(run_head_valid),
      .out_ready(run_take || run_head_drop),
      .out_data (run_head),
      .count    (run_count)
  );

  assign read_new = '{
          half: run_head.half,
          granule: run_head.granule,
          modulation: run_head.modulation,
          rotate: run_head.rotate,
          word: run_head.word,
          reads: run_head.reads
      };

  kt_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(RunDepth)
  ) u_read_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (run_take),
      .in_ready (read_push_ready),
      .in_data  (read_new),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data (read_run),
      .count    (read_count)
  );

  // READER
  // Every run ends with a flush slot that sends the partial last line, and every
  // slot can push one beat, so a slot starts only with room for the whole pipeline.
  logic    [PackRunWordsW-1:0] slot_q;
  logic    [   DataCountW-1:0] data_count;
  logic                        slot;
  logic                        slot_flush;
  logic                        r1_valid;
  logic                        r1_flush;
  logic                        r1_first;
  logic                        r1_last;
  logic                        r1_half;
  logic    [              1:0] r1_rotate;
  logic    [              2:0] r1_granule;
  kt_mod_e                     r1_mod;
  logic                        r2_valid;

  assign slot = read_valid && ((32'(data_count) + 32'(r1_valid) + 32'(r2_valid)) < DataDepth);
  assign slot_flush = (slot_q == read_run.reads);
  assign read_pop = slot && slot_flush;
  assign bank_re = slot && !slot_flush;
  assign bank_half = read_run.half;
  assign bank_addr = read_run.word + PackBankAddrW'(slot_q);
  assign drained = (run_count == '0) && (read_count == '0) && !r1_valid && !r2_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q   <= '0;
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= slot;
      if (slot) slot_q <= slot_flush ? '0 : slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot) begin
      r1_flush <= slot_flush;
      r1_first <= (slot_q == '0);
      r1_last <= (slot_q == read_run.reads - 1'b1);
      r1_half <= read_run.half;
      r1_rotate <= read_run.rotate;
      r1_granule <= read_run.granule;
      r1_mod <= read_run.modulation;
    end
  end

  // COMPACTION
  // Subcarrier 4 c + j of the run comes from lane bank (j + layer) mod 4.
  logic [Lanes-1:0][PackWordW-1:0] re_words;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      re_words[j] = bank_rdata[r1_half][2'(j)+r1_rotate];
    end
  end

  logic                                         r2_flush;
  logic                                         r2_first;
  logic                                         r2_last;
  logic [                2:0]                   r2_granule;
  logic [                2:0]                   r2_count;  // granules in the vector, Qm / 2
  logic [PackVecGranules-1:0][PackGranuleW-1:0] r2_vec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      r2_flush <= r1_flush;
      r2_first <= r1_first;
      r2_last <= r1_last;
      r2_granule <= r1_granule;
      r2_count <= 3'(r1_mod) + 3'd1;
      r2_vec <= kt_pack_compact(r1_mod, re_words);
    end
  end

  // LINE ASSEMBLY
  logic           [PackGranules-1:0][PackGranuleW-1:0] line_q;
  logic           [PackGranules-1:0]                   mask_q;
  logic           [             2:0]                   pos_q;

  logic           [PackGranules-1:0][PackGranuleW-1:0] cur_line;
  logic           [PackGranules-1:0]                   cur_mask;
  logic           [             2:0]                   cur_pos;
  kt_pack_merge_t                                      merge;
  logic                                                emit;
  beat_t                                               emit_beat;
  logic           [PackGranules-1:0][PackGranuleW-1:0] next_line;
  logic           [PackGranules-1:0]                   next_mask;
  logic           [             2:0]                   next_pos;

  always_comb begin
    cur_line = r2_first ? '0 : line_q;
    cur_mask = r2_first ? '0 : mask_q;
    cur_pos = r2_first ? r2_granule : pos_q;
    merge = kt_pack_merge(cur_line, cur_mask, cur_pos, r2_vec, r2_count);

    emit = 1'b0;
    emit_beat = '0;
    next_line = cur_line;
    next_mask = cur_mask;
    next_pos = cur_pos;
    if (r2_flush) begin
      emit = |cur_mask;
      emit_beat = '{data: cur_line, granules: cur_mask, last: 1'b1};
      next_mask = '0;
    end else begin
      next_line = merge.line;
      next_mask = merge.mask;
      next_pos  = merge.fill[2:0];
      if (merge.fill >= 4'(PackGranules)) begin
        emit = 1'b1;
        emit_beat = '{
            data: merge.line,
            granules: merge.mask,
            last: r2_last && (merge.fill == 4'(PackGranules))
        };
        next_line = merge.spill_line;
        next_mask = merge.spill_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
      pos_q  <= '0;
    end else if (r2_valid) begin
      mask_q <= next_mask;
      pos_q  <= next_pos;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid) line_q <= next_line;
  end

  // DATA QUEUE
  beat_t data_head;
  logic  data_push_ready;

  kt_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(DataDepth)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r2_valid && emit),
      .in_ready (data_push_ready),
      .in_data  (emit_beat),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  // room for every beat is reserved when its slot starts
  logic unused_ready;
  assign unused_ready = data_push_ready;

  assign data = data_head.data;
  assign data_granules = data_head.granules;
  assign data_last = data_head.last;

endmodule
