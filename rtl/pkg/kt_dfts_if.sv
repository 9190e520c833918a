// Scratch fence and averaged SINR between the packer and the transform pass.
interface kt_dfts_if;
  import kt_pkg::*;

  // FENCE, packer to transform pass
  // One pulse per DFT-s-OFDM job once its last RE has retired and every one
  // of its scratch writes has its write response or has timed out.
  logic                      fence_valid;
  logic [        KtTagW-1:0] fence_tag;

  // AVERAGED SINR, transform pass to packer
  // One pulse per DFT-s-OFDM layer of the job before its first pass LLR.
  logic                      sinr_valid;
  logic [        KtTagW-1:0] sinr_tag;
  logic [      KtLayerW-1:0] sinr_layer;
  logic [        KtRhoW-1:0] sinr_rho;  // rho_bar in Q16.4

  modport packer(output fence_valid, fence_tag, input sinr_valid, sinr_tag, sinr_layer, sinr_rho);
  modport pass(input fence_valid, fence_tag, output sinr_valid, sinr_tag, sinr_layer, sinr_rho);
endinterface
