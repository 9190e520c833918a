// Gather bank geometry and records shared by the blocks of the packer.
package kt_pack_pkg;
  import kt_pkg::*;

  // GATHER BANK
  // One bank word holds the LLRs of one layer-RE, so bytes above Qm are unused.
  // A lane bank of 2,304 words is built as 2,048 + 256 words, so that each RAM
  // tiles into a power-of-two number of macro rows.
  localparam int PackBankWords = 2304;  // 72 KB over four lane banks
  localparam int PackBankAddrW = 12;
  localparam int PackLowWords = 2048;
  localparam int PackLowAddrW = 11;
  localparam int PackHighWords = PackBankWords - PackLowWords;
  localparam int PackHighAddrW = 8;
  localparam int PackWordW = KtMaxQm * KtLlrW;
  localparam int PackGroupRbW = 7;  // RBs of one group, 1 to 64
  localparam int PackRunWordsW = 8;  // words of one run in one lane bank, 3 to 192
  localparam int PackRunBytesW = 13;  // bytes of one run, up to 6,144
  localparam int PackGranules = 8;  // 8-byte granules of a write beat
  localparam int PackGranuleW = 64;
  localparam int PackVecGranules = 4;  // granules from one bank read, at most 4 Qm bytes
  localparam int PackLineEntries = KtWrDataW / KtFaultW;  // fault entries per line

  // per-job geometry, a function of U only
  typedef struct packed {
    logic [PackGroupRbW-1:0]  group_rbs;     // G
    logic [PackRunWordsW-1:0] run_words;     // 3 G
    logic [PackRunWordsW-1:0] symbol_words;  // 3 G U
    logic [PackBankAddrW-1:0] quad_words;    // 12 G, four layers of one symbol
    logic [2:0]               beats;         // beats per subcarrier and symbol
  } kt_pack_geom_t;

  // one full group handed from the fill side to the drain
  typedef struct packed {
    logic                     half;
    logic [KtTagW-1:0]        tag;
    logic [KtRbW-1:0]         rb_base;    // first RB of the group within the job
    logic [PackGroupRbW-1:0]  rbs;        // RBs in the group
    logic [4:0]               layers;
    logic [PackRunWordsW-1:0] run_words;
  } kt_pack_group_t;

  // one beat of the transform pass: time points n to n + 3 of one layer and symbol
  typedef struct packed {
    logic [KtTagW-1:0]                        tag;
    logic [KtSymbolW-1:0]                     symbol;
    logic [KtScW-1:0]                         sc;          // n
    logic                                     job_last;
    logic [KtLayerW-1:0]                      layer;
    kt_mod_e                                  modulation;
    logic [KtLanesPerBeat-1:0][PackWordW-1:0] llr;
  } kt_pack_pass_beat_t;

  // one vector merged into a partial line
  typedef struct packed {
    logic [3:0]                                fill;        // granules held after the merge
    logic [PackGranules-1:0][PackGranuleW-1:0] line;
    logic [PackGranules-1:0]                   mask;
    logic [PackGranules-1:0][PackGranuleW-1:0] spill_line;  // granules past the line end
    logic [PackGranules-1:0]                   spill_mask;
  } kt_pack_merge_t;

  // layers below U
  function automatic logic [KtMaxLayers-1:0] kt_layer_mask(input logic [4:0] layers);
    return KtMaxLayers'((17'd1 << layers) - 17'd1);
  endfunction

  // G = floor(64 / U), so the U x 144 layer-REs of G RBs fill at most the
  // 9,216 words of a bank.
  function automatic kt_pack_geom_t kt_pack_geom(input logic [4:0] layers);
    kt_pack_geom_t geom;
    logic [PackGroupRbW-1:0] rbs;
    logic [PackRunWordsW-1:0] symbol_words;
    unique case (layers)
      5'd1: {rbs, symbol_words} = {7'd64, 8'd192};
      5'd2: {rbs, symbol_words} = {7'd32, 8'd192};
      5'd3: {rbs, symbol_words} = {7'd21, 8'd189};
      5'd4: {rbs, symbol_words} = {7'd16, 8'd192};
      5'd5: {rbs, symbol_words} = {7'd12, 8'd180};
      5'd6: {rbs, symbol_words} = {7'd10, 8'd180};
      5'd7: {rbs, symbol_words} = {7'd9, 8'd189};
      5'd8: {rbs, symbol_words} = {7'd8, 8'd192};
      5'd9: {rbs, symbol_words} = {7'd7, 8'd189};
      5'd10: {rbs, symbol_words} = {7'd6, 8'd180};
      5'd11: {rbs, symbol_words} = {7'd5, 8'd165};
      5'd12: {rbs, symbol_words} = {7'd5, 8'd180};
      5'd13: {rbs, symbol_words} = {7'd4, 8'd156};
      5'd14: {rbs, symbol_words} = {7'd4, 8'd168};
      5'd15: {rbs, symbol_words} = {7'd4, 8'd180};
      default: {rbs, symbol_words} = {7'd4, 8'd192};
    endcase
    geom.group_rbs = rbs;
    geom.run_words = PackRunWordsW'({rbs, 1'b0}) + PackRunWordsW'(rbs);
    geom.symbol_words = symbol_words;
    geom.quad_words = PackBankAddrW'({rbs, 3'b000}) + PackBankAddrW'({rbs, 2'b00});
    geom.beats = 3'((layers + 5'd3) >> 2);
    return geom;
  endfunction

  // BYTE COMPACTION
  // RE j of the vector takes bytes Qm j to Qm j + Qm - 1.
  function automatic logic [PackVecGranules*PackGranuleW-1:0] kt_pack_compact(
      input kt_mod_e modulation, input logic [KtLanesPerBeat-1:0][PackWordW-1:0] words);
    logic [PackVecGranules*PackGranuleW-1:0] packed_bytes;
    packed_bytes = '0;
    for (int mod = 0; mod < 4; mod++) begin
      if (int'(modulation) == mod) begin
        for (int j = 0; j < KtLanesPerBeat; j++) begin
          for (int byte_index = 0; byte_index < 2 * (mod + 1); byte_index++) begin
            packed_bytes[8*(2*(mod+1)*j+byte_index)+:8] = words[j][8*byte_index+:8];
          end
        end
      end
    end
    return packed_bytes;
  endfunction

  // LINE ASSEMBLY
  // The vector's count granules are placed from granule pos on, and those past
  // the end of the line are returned at the bottom of the spill line.
  function automatic kt_pack_merge_t kt_pack_merge(
      input logic [PackGranules-1:0][PackGranuleW-1:0] line, input logic [PackGranules-1:0] mask,
      input logic [2:0] pos, input logic [PackVecGranules-1:0][PackGranuleW-1:0] vec,
      input logic [2:0] count);
    localparam int WideGranules = PackGranules + PackVecGranules;
    kt_pack_merge_t merge;
    logic [WideGranules-1:0][PackGranuleW-1:0] wide;
    logic [WideGranules-1:0] wide_mask;
    logic [3:0] index;

    for (int granule = 0; granule < WideGranules; granule++) begin
      index = 4'(granule) - 4'(pos);
      wide[granule] = vec[index[1:0]];
      wide_mask[granule] = (4'(granule) >= 4'(pos)) && (index < 4'(count));
    end

    merge.fill = 4'(pos) + 4'(count);
    merge.line = line;
    merge.mask = mask | wide_mask[PackGranules-1:0];
    for (int granule = 0; granule < PackGranules; granule++) begin
      if (wide_mask[granule]) merge.line[granule] = wide[granule];
    end

    merge.spill_line = '0;
    merge.spill_mask = '0;
    for (int granule = 0; granule < PackVecGranules; granule++) begin
      merge.spill_line[granule] = wide[PackGranules+granule];
      merge.spill_mask[granule] = wide_mask[PackGranules+granule];
    end
    return merge;
  endfunction

endpackage
