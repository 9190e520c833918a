// Gather bank geometry and records shared by the blocks of the packer.
package kt_pack_pkg;
  import kt_pkg::*;

  // GATHER BANK
  // One bank word holds the LLRs of one layer-RE, so bytes above Qm are unused.
  localparam int PackBankWords = 1152;  // 36 KB over four lane banks
  localparam int PackBankAddrW = 11;
  localparam int PackWordW = KtMaxQm * KtLlrW;
  localparam int PackGroupRbW = 6;  // RBs of one group, 1 to 32
  localparam int PackRunWordsW = 7;  // words of one run in one lane bank, 3 to 96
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

  // layers below U
  function automatic logic [KtMaxLayers-1:0] kt_layer_mask(input logic [4:0] layers);
    return KtMaxLayers'((17'd1 << layers) - 17'd1);
  endfunction

  // G is the most RBs whose U x 144 layer-REs fit the 4608 words of a bank.
  function automatic kt_pack_geom_t kt_pack_geom(input logic [4:0] layers);
    kt_pack_geom_t geom;
    logic [PackGroupRbW-1:0] rbs;
    logic [PackRunWordsW-1:0] symbol_words;
    unique case (layers)
      5'd1: {rbs, symbol_words} = {6'd32, 7'd96};
      5'd2: {rbs, symbol_words} = {6'd16, 7'd96};
      5'd3: {rbs, symbol_words} = {6'd10, 7'd90};
      5'd4: {rbs, symbol_words} = {6'd8, 7'd96};
      5'd5: {rbs, symbol_words} = {6'd6, 7'd90};
      5'd6: {rbs, symbol_words} = {6'd5, 7'd90};
      5'd7: {rbs, symbol_words} = {6'd4, 7'd84};
      5'd8: {rbs, symbol_words} = {6'd4, 7'd96};
      5'd9: {rbs, symbol_words} = {6'd3, 7'd81};
      5'd10: {rbs, symbol_words} = {6'd3, 7'd90};
      5'd11: {rbs, symbol_words} = {6'd2, 7'd66};
      5'd12: {rbs, symbol_words} = {6'd2, 7'd72};
      5'd13: {rbs, symbol_words} = {6'd2, 7'd78};
      5'd14: {rbs, symbol_words} = {6'd2, 7'd84};
      5'd15: {rbs, symbol_words} = {6'd2, 7'd90};
      default: {rbs, symbol_words} = {6'd2, 7'd96};
    endcase
    geom.group_rbs = rbs;
    geom.run_words = PackRunWordsW'({rbs, 1'b0}) + PackRunWordsW'(rbs);
    geom.symbol_words = symbol_words;
    geom.quad_words = PackBankAddrW'({rbs, 3'b000}) + PackBankAddrW'({rbs, 2'b00});
    geom.beats = 3'((layers + 5'd3) >> 2);
    return geom;
  endfunction

endpackage
