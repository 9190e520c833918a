// Shared widths, codes and records of the Keatite-MUD detector.
package kt_pkg;

  // SIZES
  localparam int KtTags = 4;
  localparam int KtTagW = 2;
  localparam int KtMaxLayers = 16;
  localparam int KtLayerW = 4;  // layer index
  localparam int KtSymbols = 12;
  localparam int KtSymbolW = 4;
  localparam int KtScPerRb = 12;
  localparam int KtMaxRb = 273;
  localparam int KtRbW = 9;
  localparam int KtScW = 12;  // subcarrier index within a job
  localparam int KtAntPairW = 5;  // antenna pair index within a subcarrier

  // BUS WIDTHS
  localparam int KtAddrW = 40;
  localparam int KtAxiIdW = 4;
  localparam int KtSmpDataW = 1024;
  localparam int KtChnDataW = 512;
  localparam int KtWrDataW = 512;
  localparam int KtBeatsW = 9;  // beats of one read or write request, 1 to 256
  localparam int KtTimeoutW = 24;
  localparam int KtRingIdxW = 12;

  // NUMBER FORMATS
  localparam int KtIqW = 16;  // input I or Q
  localparam int KtMantW = 18;  // A', Y, L, X mantissas
  localparam int KtAccW = 40;  // Gram accumulators
  localparam int KtXW = 16;  // equalized symbol, 2^12 per unit energy
  localparam int KtMuW = 17;  // mu16 and nu16, 0 to 2^16
  localparam int KtNoiseW = 17;  // n'_i in Q.17
  localparam int KtLayerExpW = 6;  // e_i, 0 to 20
  localparam int KtBfpExpW = 4;  // eH and ey, 0 to 14
  localparam int KtShiftW = 8;  // signed shared exponents and shifts
  localparam int KtScaleW = 16;  // LLR scale mantissa cm
  localparam int KtLlrW = 8;
  localparam int KtRhoW = 20;  // SINR in Q16.4
  localparam int KtFaultW = 32;
  localparam int KtStatusBytes = 128;
  localparam int KtLanesPerBeat = 4;  // layer-REs per demapper beat
  localparam int KtMaxQm = 8;
  localparam int KtPrecLineW = 9;  // line of a precoder block, 0 to 256
  localparam int KtStepErrW = 32;  // b^2 in Q0.32
  localparam int KtTermsW = 2;  // Neumann terms K, 1 to 3

  // CODES
  typedef enum logic [1:0] {
    KT_MODE_EXACT    = 2'd0,
    KT_MODE_ADAPTIVE = 2'd1,
    KT_MODE_APPROX   = 2'd2
  } kt_mode_e;

  typedef enum logic [1:0] {
    KT_MOD_QPSK   = 2'd0,
    KT_MOD_QAM16  = 2'd1,
    KT_MOD_QAM64  = 2'd2,
    KT_MOD_QAM256 = 2'd3
  } kt_mod_e;

  typedef enum logic [7:0] {
    KT_CODE_OK              = 8'd0,
    KT_CODE_BAD_DESCRIPTOR  = 8'd1,
    KT_CODE_UNSUPPORTED     = 8'd2,
    KT_CODE_ABORTED         = 8'd3,
    KT_CODE_SEQUENCE_ERROR  = 8'd4,
    KT_CODE_WRITE_ERROR     = 8'd5,
    KT_CODE_DESC_READ_ERROR = 8'd6
  } kt_code_e;

  // detail bytes of ABORTED, SEQUENCE_ERROR and WRITE_ERROR
  localparam logic [7:0] KtDetailSlverr = 8'd1;
  localparam logic [7:0] KtDetailDecerr = 8'd2;
  localparam logic [7:0] KtDetailTimeout = 8'd3;
  localparam logic [7:0] KtDetailRlastEarly = 8'd1;
  localparam logic [7:0] KtDetailRlastMissing = 8'd2;
  localparam logic [7:0] KtDetailBadTile = 8'd3;

  typedef enum logic [1:0] {
    KT_DST_DESC    = 2'd0,
    KT_DST_CHAN    = 2'd1,
    KT_DST_SMP     = 2'd2,
    KT_DST_SCRATCH = 2'd3
  } kt_rd_dst_e;

  typedef enum logic [2:0] {
    KT_WR_LLR      = 3'd0,
    KT_WR_FAULT    = 3'd1,
    KT_WR_STATUS   = 3'd2,
    KT_WR_SCRATCH  = 3'd3,
    KT_WR_PRECODER = 3'd4
  } kt_wr_kind_e;

  typedef enum logic [1:0] {
    KT_RESP_OKAY   = 2'd0,
    KT_RESP_EXOKAY = 2'd1,
    KT_RESP_SLVERR = 2'd2,
    KT_RESP_DECERR = 2'd3
  } kt_axi_resp_e;

  // fault entry bits
  localparam int KtFaultClipSample = 16;
  localparam int KtFaultClipChannel = 17;
  localparam int KtFaultZeroColumn = 18;
  localparam int KtFaultLoaded = 19;
  localparam int KtFaultFailed = 20;
  localparam int KtFaultPromoted = 21;

  // arithmetic constants
  localparam int KtPivotMin = 32;  // 2^-12 in Q.17
  localparam int KtLoading = 512;  // 2^-8 in Q.17
  localparam int KtRecipLatency = 5;

  // COMPLEX VALUES
  // memory order: I in the low half
  typedef struct packed {
    logic signed [KtIqW-1:0] q;
    logic signed [KtIqW-1:0] i;
  } kt_iq16_t;

  typedef struct packed {
    logic signed [KtMantW-1:0] q;
    logic signed [KtMantW-1:0] i;
  } kt_cm18_t;

  // JOB CONTEXT
  typedef struct packed {
    logic [31:0]                 job_id;
    logic [KtRingIdxW-1:0]       ring_index;
    kt_code_e                    early_code;      // OK, BAD_DESCRIPTOR or UNSUPPORTED
    logic [7:0]                  early_detail;
    logic [4:0]                  layers;          // U, 1 to 16
    logic [6:0]                  antennas;        // B, 16, 32 or 64
    kt_mode_e                    mode;
    logic [3:0]                  spacing;
    logic [1:0]                  neumann_terms;
    logic                        init_per_layer;
    logic                        precoder_en;
    logic [KtRbW-1:0]            rb_first;
    logic [KtRbW-1:0]            rb_count;        // N
    logic [15:0]                 n0_mant;
    logic signed [7:0]           n0_exp;
    logic [15:0]                 tau;
    logic [15:0]                 llr_scale;
    logic [KtMaxLayers-1:0][1:0] modulation;
    logic [KtMaxLayers-1:0]      dfts;
    logic [15:0]                 alpha;
    logic [KtAddrW-1:0]          smp_addr;
    logic [31:0]                 smp_stride;
    logic [KtAddrW-1:0]          chn_addr;
    logic [31:0]                 chn_stride;
    logic [KtAddrW-1:0]          llr_addr;
    logic [31:0]                 llr_stride;
    logic [KtAddrW-1:0]          fault_addr;
    logic [KtAddrW-1:0]          status_addr;
    logic [KtAddrW-1:0]          scratch_addr;
    logic [KtAddrW-1:0]          precoder_addr;
  } kt_ctx_t;

  // first error of a job
  typedef struct packed {
    logic               valid;
    kt_code_e           code;
    logic [7:0]         detail;
    logic [KtAddrW-1:0] addr;
  } kt_job_err_t;

  // READ ROUTING
  // tile is the RB index within the job, row the layer or data symbol, beat the beat within the row
  typedef struct packed {
    logic [KtTagW-1:0] tag;
    kt_rd_dst_e        dst;
    logic [KtRbW-1:0]  tile;
    logic [3:0]        row;
    logic [5:0]        beat;
  } kt_rd_route_t;

  // SUBCARRIER SIDE INFORMATION
  typedef struct packed {
    logic [KtTagW-1:0]      tag;
    logic [KtScW-1:0]       sc;            // within the job
    logic                   job_last;      // last subcarrier of the job
    logic [4:0]             layers;        // U
    logic [KtBfpExpW-1:0]   exp_h;
    logic [KtBfpExpW-1:0]   exp_y;
    logic [KtMaxLayers-1:0] zero_column;
    logic                   clip_channel;
    logic [KtSymbols-1:0]   clip_sample;
  } kt_sc_flags_t;

  typedef struct packed {
    kt_sc_flags_t                            flags;
    logic [KtMaxLayers-1:0][KtLayerExpW-1:0] layer_exp;  // e_i
    logic [KtMaxLayers-1:0][KtNoiseW-1:0]    noise;      // n'_i
    logic [KtMaxLayers-1:0][KtShiftW-1:0]    noise_exp;  // ne_i, signed
    logic signed [KtShiftW-1:0]              mf_exp;     // F
  } kt_gram_info_t;

  typedef struct packed {
    kt_gram_info_t              gram;
    logic signed [KtShiftW-1:0] inv_exp;   // xe
    logic                       loaded;
    logic                       failed;
    logic                       promoted;
    logic [KtStepErrW-1:0]      step_err;  // b^2 of a passing step, zero for a Cholesky inverse
  } kt_eq_info_t;

  // STEP LINK
  // The base fields are unused in approximate mode.
  typedef struct packed {
    kt_gram_info_t                           gram;            // of the stepped subcarrier w
    logic [KtMaxLayers-1:0][KtLayerExpW-1:0] base_layer_exp;  // e_c,i
    logic signed [KtShiftW-1:0]              base_inv_exp;    // xe_c
    logic [KtBfpExpW-1:0]                    base_exp_h;      // eH of the base
    logic                                    base_loaded;
    logic                                    base_failed;
    logic                                    approx;          // initializer instead of a base
    logic [KtTermsW-1:0]                     terms;           // K
  } kt_step_req_t;

  typedef struct packed {
    logic [KtTagW-1:0]          tag;
    logic [KtScW-1:0]           sc;
    logic                       pass;
    logic signed [KtShiftW-1:0] inv_exp;   // xe_w
    logic [KtStepErrW-1:0]      step_err;  // b^2
  } kt_step_rsp_t;

  // one layer-RE towards the demapper
  typedef struct packed {
    logic                       valid;
    logic [KtLayerW-1:0]        layer;
    kt_mod_e                    modulation;
    logic                       erase;
    kt_iq16_t                   x;
    logic [KtMuW-1:0]           mu;          // mu16
    logic [KtScaleW-1:0]        scale;       // cm
    logic signed [KtShiftW-1:0] shift;       // csh
  } kt_re_lane_t;

  // one layer-RE of LLRs towards the packer, bit j in llr[j]
  typedef struct packed {
    logic                           valid;
    logic [KtLayerW-1:0]            layer;
    kt_mod_e                        modulation;
    logic [KtMaxQm-1:0][KtLlrW-1:0] llr;
  } kt_llr_lane_t;

  // per-subcarrier record towards the packer
  typedef struct packed {
    logic [KtTagW-1:0]                  tag;
    logic [KtScW-1:0]                   sc;
    logic                               job_last;
    logic [KtFaultW-1:0]                fault;
    logic [KtMaxLayers-1:0]             sinr_valid;   // layer not erased for the whole subcarrier
    logic [KtMaxLayers-1:0][KtRhoW-1:0] rho;
    logic [3:0]                         clipped_res;  // data symbols with a clipped sample
  } kt_sc_stat_t;

  // HELPERS
  function automatic int unsigned kt_qm(input kt_mod_e modulation);
    return 2 * (int'(modulation) + 1);
  endfunction

endpackage
