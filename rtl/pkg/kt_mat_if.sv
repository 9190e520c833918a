// Row stream of one subcarrier's matrices: U matrix rows, then 12 matched-filter rows where carried.
// Matrix rows hold A' (upper triangle valid) or the full Hermitian X, by link.
interface kt_mat_if #(
    parameter type InfoT = kt_pkg::kt_gram_info_t
);
  import kt_pkg::*;

  logic                       valid;
  logic                       ready;
  InfoT                       info;  // stable over the subcarrier
  logic     [            5:0] slot;  // window slot, where the link uses one
  logic                       is_mf;  // row of Y (symbol index in row)
  logic     [   KtLayerW-1:0] row;
  logic                       last;  // last row of the subcarrier
  kt_cm18_t [KtMaxLayers-1:0] data;

  modport src(output valid, info, slot, is_mf, row, last, data, input ready);
  modport dst(input valid, info, slot, is_mf, row, last, data, output ready);
endinterface
