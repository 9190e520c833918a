// Widths, step codes and records inside the Cholesky engine.
package kt_chol_pkg;
  import kt_pkg::*;

  // SIZES
  localparam int Lanes = KtMaxLayers;
  localparam int IdxW = KtLayerW;  // row or column index
  localparam int CtxIdW = 3;  // context within a core, up to 8
  localparam int CtxAddrW = CtxIdW + IdxW;

  // NUMBER FORMATS
  localparam int MW = 26;  // M in Q9.17
  localparam int MMax = (1 << (MW - 1)) - 1;
  localparam int AccW = 58;  // exact sums of every step
  localparam int CW = 25;  // factorization column before scaling
  localparam int SW = 31;  // substitution sum after rounding
  localparam int RW = 18;  // reciprocal square root, Q1.17
  localparam int RkW = RW + 5;  // r 2^k, the diagonal of M
  localparam int KW = 3;  // pivot normalization shift k, 0 to 5
  localparam int SxW = 6;  // inverse rounding shift sx, 18 to 39
  localparam int PivotW = 17;  // clamped pivot d

  // PIPELINE DEPTHS
  // in cycles from the first stage to the registered result, which the step timing relies on
  localparam int MacLatency = 6;  // lane operands to accumulated sum
  localparam int FactorLatency = 11;  // sum to column of L and pivot
  localparam int SubstLatency = 3;  // sum to row of M

  typedef struct packed {
    logic signed [MW-1:0] q;
    logic signed [MW-1:0] i;
  } kt_cm26_t;

  typedef struct packed {
    logic signed [AccW-1:0] q;
    logic signed [AccW-1:0] i;
  } kt_cacc_t;

  // STEPS
  // factor: column j of L, subst: row i of M, diag: diagonal of P, prod: row i of P
  typedef enum logic [1:0] {
    KT_STEP_FACTOR = 2'd0,
    KT_STEP_SUBST  = 2'd1,
    KT_STEP_DIAG   = 2'd2,
    KT_STEP_PROD   = 2'd3
  } kt_chol_step_e;

  // travels with a step through the lanes and into its tail
  typedef struct packed {
    kt_chol_step_e     step;
    logic [CtxIdW-1:0] ctx;
    logic [IdxW-1:0]   index;   // j or i
    logic [4:0]        layers;
    logic              loaded;
    logic [RkW-1:0]    rk;      // r_i 2^k_i of the substituted row
    logic [SxW-1:0]    sx;
  } kt_chol_tag_t;

endpackage
