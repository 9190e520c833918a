// Widths, records and rounding helpers of the step engine.
package kt_sme_step_pkg;
  import kt_pkg::*;

  // SIZES
  localparam int ArrayLanes = 4;  // lanes of the shared product array
  localparam int StepLanes = 2 * ArrayLanes;  // entries per group, all of them up to U = 8
  localparam int SplitLayers = KtMaxLayers / 2;  // a lane splits in two dot products up to here
  localparam int DotLatency = 4;  // operands to exact sum
  localparam int DotW = 41;  // exact sum of 16 complex 18-bit products
  localparam int PW = 56;  // P_ij of a Neumann term
  localparam int WideW = 64;
  localparam int ExpW = 10;  // signed exponents inside the engine
  localparam int NormW = 33;  // r, where 2^32 means saturated
  localparam int MantMax = (1 << (KtMantW - 1)) - 1;
  localparam int ZeroBelow = 20;  // we_k may not fall below ze - 20
  localparam int AlphaW = 16;
  localparam int StepCountW = KtLayerW + 1;  // row and layer counts up to U
  localparam int StepBitsW = 7;  // nbits of a P component
  localparam int StepWeightW = 8;  // h of the norm, signed

  typedef logic signed [WideW-1:0] wide_t;
  typedef kt_cm18_t [KtMaxLayers-1:0] kt_row_t;

  typedef struct packed {
    logic signed [PW-1:0] q;
    logic signed [PW-1:0] i;
  } kt_cp_t;

  typedef struct packed {
    logic signed [DotW-1:0] q;
    logic signed [DotW-1:0] i;
  } kt_cdot_t;

  // SEQUENCER
  typedef enum logic [2:0] {
    SeqIdle,
    SeqResidual,  // entries of T
    SeqTerm,  // upper-triangle entries of P
    SeqWaitTerm,  // L of a term that is not the last
    SeqPass,  // P rounded into W
    SeqPassWait
  } kt_step_seq_e;

  // A group of entries, held in registers while it waits for the array.
  typedef struct packed {
    logic [StepLanes-1:0][KtLayerW-1:0] row;
    logic [StepLanes-1:0][KtLayerW-1:0] col;
    logic [StepLanes-1:0]               ok;
    logic [StepLanes-1:0]               row_end;   // last entry of its row
    logic [StepCountW-1:0]              need_row;  // row of the last entry
    logic [StepCountW-1:0]              next_row;  // first entry of the next group
    logic [StepCountW-1:0]              next_col;
    logic                               first;
    logic                               last;
  } kt_step_group_t;

  // An issued group as it passes the dot products and the stages behind them.
  typedef struct packed {
    logic [StepLanes-1:0]                    ok;
    logic [StepLanes-1:0]                    row_end;   // last entry of its row
    logic [StepLanes-1:0][KtLayerW-1:0]      row;
    logic [StepLanes-1:0][KtLayerW-1:0]      col;
    logic                                residual;  // else a Neumann term
    logic                                buffer;
    logic                                first;
    logic                                last;
    logic                                final_term;
    logic [4:0]                          layers;
    logic signed [ExpW-1:0]              shift;     // -ze for T, we - ze - 17 for P
    kt_cm18_t [StepLanes-1:0]                z_value;   // Z_ij for P
    logic signed [StepLanes-1:0][StepWeightW-1:0] weight;   // h for the norm
  } kt_step_meta_t;

  // one request as the load stage hands it on
  typedef struct packed {
    logic [KtTagW-1:0]                       tag;
    logic [KtScW-1:0]                        sc;
    logic [5:0]                              slot;
    logic [4:0]                              layers;
    logic [KtTermsW-1:0]                     terms;      // K
    logic [15:0]                             tau;
    logic signed [ExpW-1:0]                  ze;
    logic [KtMaxLayers-1:0][KtLayerExpW-1:0] layer_exp;  // e_i of w
  } kt_step_slot_t;

  // GROUP PLAN
  // Entries of T run over every column of a row, those of P over j >= i.
  // Rows run alternately forward and backward, and the plan carries the
  // mirrored column beside the forward one. Every lane is placed from the
  // start of the group, not from the lane before it, to keep the plan off a
  // chain of eight lanes: entry p lies k rows on, where k counts the rows
  // that begin at or before it. Eight entries reach at most four more rows,
  // because a fifth begins 11 entries or more on in either matrix.
  localparam int PlanRows = 4;
  localparam int PlanW = 7;  // entry offsets from the start of the group

  function automatic kt_step_group_t plan_group(logic [StepCountW-1:0] row, logic [StepCountW-1:0] col,
                                                logic [4:0] layers, logic residual);
    kt_step_group_t plan;
    logic [StepCountW-1:0] count;
    logic [StepCountW-1:0] last_col;
    logic [StepCountW-1:0] rows_left;
    logic [PlanW-1:0] span;  // row length in T, rows left in P
    logic in_request;  // start inside the request
    logic split;
    logic [PlanW-1:0] offset[PlanRows+1];  // first entry of row + k
    logic [PlanRows:0] reached;  // row + k is a row of the request, or its end
    logic [StepCountW-1:0] base[PlanRows+1];  // column of entry p in row + k is base + p
    logic [StepCountW-1:0] mirror[PlanRows+1];  // and its mirrored column mirror - p
    logic [StepCountW-1:0] r[StepLanes+1];
    logic [StepCountW-1:0] c[StepLanes+1];
    logic [KtLayerW-1:0] lane_col[StepLanes+1];  // the column a lane reads
    logic [StepLanes:0] row_end;
    logic [StepLanes:0] live;  // entry p lies inside the request
    logic [StepCountW-1:0] end_row;  // where a request without entries left stops
    logic [StepCountW-1:0] end_col;
    logic [KtLayerW-1:0] end_lane_col;
    logic full;

    count = StepCountW'(layers);
    last_col = count - 1'b1;
    rows_left = count - row;
    in_request = row < count;
    span = residual ? PlanW'(count) : PlanW'(rows_left);
    split = layers <= 5'(SplitLayers);

    // ROWS THE GROUP CAN REACH
    offset[0] = '0;
    reached[0] = 1'b1;
    base[0] = col;
    mirror[0] = last_col - col + (residual ? '0 : row);
    for (int k = 1; k <= PlanRows; k++) begin
      offset[k] = PlanW'(count - col) + PlanW'(k - 1) * span - (residual ? '0 : PlanW'(k * (k - 1) / 2));
      reached[k] = StepCountW'(k) <= rows_left;
      base[k] = (residual ? '0 : row + StepCountW'(k)) - StepCountW'(offset[k]);
      mirror[k] = last_col + StepCountW'(offset[k]);
    end

    // ENTRIES FROM THE START
    // Entry p ends its row where the next row begins at p + 1.
    for (int p = 0; p <= StepLanes; p++) begin
      r[p] = row;
      c[p] = base[0] + StepCountW'(p);
      lane_col[p] = row[0] ? KtLayerW'(mirror[0] - StepCountW'(p)) : KtLayerW'(base[0] + StepCountW'(p));
      live[p] = in_request;
      row_end[p] = 1'b0;
      for (int k = 1; k <= PlanRows; k++) begin
        if (reached[k] && offset[k] <= PlanW'(p)) begin
          r[p] = row + StepCountW'(k);
          c[p] = base[k] + StepCountW'(p);
          lane_col[p] = (row[0] != (k % 2 == 1)) ? KtLayerW'(mirror[k] - StepCountW'(p))
                                        : KtLayerW'(base[k] + StepCountW'(p));
          live[p] = in_request && StepCountW'(k) != rows_left;
        end
        if (reached[k] && offset[k] == PlanW'(p + 1)) begin
          row_end[p] = 1'b1;
        end
      end
    end

    // END OF THE REQUEST
    // Past the last entry, or where the group started when no entry is left.
    end_row = in_request ? count : row;
    end_col = in_request ? (residual ? '0 : count) : col;
    end_lane_col = !end_row[0] ? KtLayerW'(end_col) : in_request ? KtLayerW'(last_col) : KtLayerW'(mirror[0]);

    // LANES
    // A lane without an entry repeats where the group ends. Above U = 8 the
    // upper four lanes idle, and the group ends after four entries.
    plan = '0;
    plan.first = row == '0 && col == '0;
    for (int l = 0; l < StepLanes; l++) begin
      if (split || l < ArrayLanes) begin
        plan.ok[l] = live[l];
        plan.row[l] = live[l] ? KtLayerW'(r[l]) : KtLayerW'(end_row);
        plan.col[l] = live[l] ? lane_col[l] : end_lane_col;
        plan.row_end[l] = live[l] ? row_end[l] : end_col == last_col;
      end else begin
        plan.ok[l] = 1'b0;
        plan.row[l] = live[ArrayLanes-1] ? KtLayerW'(r[ArrayLanes]) : KtLayerW'(end_row);
        plan.col[l] = live[ArrayLanes-1] ? lane_col[ArrayLanes] : end_lane_col;
        plan.row_end[l] = live[ArrayLanes-1] ? row_end[ArrayLanes] : end_col == last_col;
      end
    end

    full = split ? live[StepLanes-1] : live[ArrayLanes-1];
    if (full) begin
      plan.need_row = split ? r[StepLanes-1] : r[ArrayLanes-1];
      plan.next_row = split ? r[StepLanes] : r[ArrayLanes];
      plan.next_col = split ? c[StepLanes] : c[ArrayLanes];
      plan.last = split ? !live[StepLanes] : !live[ArrayLanes];
    end else begin
      plan.need_row = in_request ? last_col : '0;
      plan.next_row = end_row;
      plan.next_col = end_col;
      plan.last = 1'b1;
    end
    return plan;
  endfunction

  // HELPERS
  // rnd(value, shift) of the arithmetic note. A left shift must not
  // overflow, which each caller ensures by clamping its shift.
  function automatic wide_t round_shift(wide_t value, int shift);
    if (shift <= 0) begin
      return value <<< (-shift);
    end
    if (shift >= WideW) begin
      return '0;
    end
    return ((value >>> (shift - 1)) + wide_t'(1)) >>> 1;
  endfunction

  function automatic logic signed [KtMantW-1:0] sat_mant(wide_t value);
    if (value > wide_t'(MantMax)) begin
      return KtMantW'(MantMax);
    end
    if (value < -wide_t'(MantMax)) begin
      return -KtMantW'(MantMax);
    end
    return KtMantW'(value);
  endfunction

  // A rounded and saturated mantissa as base + up. The increment is left to
  // the next stage, so that no carry runs through the shift.
  typedef struct packed {
    logic signed [KtMantW-1:0] base;
    logic                      up;
  } kt_part_t;

  typedef struct packed {
    kt_part_t q;
    kt_part_t i;
  } kt_cpart_t;

  typedef kt_cpart_t [KtMaxLayers-1:0] kt_part_row_t;

  // sat_mant(round_shift(value, shift)) in two parts. Past the shift, h is
  // the value without its rounding bit, and h + up saturates exactly when h
  // lies beyond the range or on its edge with up set (or clear below zero).
  function automatic kt_part_t round_part(wide_t value, int shift);
    kt_part_t part;
    wide_t moved;
    logic high_zero;
    logic high_ones;
    part = '0;
    if (shift <= 0) begin
      part.base = sat_mant(value <<< (-shift));
      return part;
    end
    if (shift >= WideW) begin
      return part;
    end
    moved = value >>> (shift - 1);
    part.up = moved[0];
    moved = moved >>> 1;
    high_zero = moved[WideW-1:KtMantW-1] == '0;
    high_ones = &moved[WideW-1:KtMantW-1];
    if ((!moved[WideW-1] && !high_zero) || (high_zero && &moved[KtMantW-2:0] && part.up)) begin
      part.base = KtMantW'(MantMax);
      part.up = 1'b0;
    end else if ((moved[WideW-1] && !high_ones)
        || (high_ones && moved[KtMantW-2:0] == '0 && !part.up)) begin
      part.base = -KtMantW'(MantMax);
      part.up = 1'b0;
    end else begin
      part.base = moved[KtMantW-1:0];
    end
    return part;
  endfunction

  // -(base + up) is ~base + !up, so a negation costs no second carry.
  function automatic kt_part_t flip_part(kt_part_t part, logic flip);
    kt_part_t result;
    result.base = part.base ^ {KtMantW{flip}};
    result.up = part.up ^ flip;
    return result;
  endfunction

  function automatic logic signed [KtMantW-1:0] part_sum(kt_part_t part);
    return part.base + KtMantW'(part.up);
  endfunction

  function automatic kt_row_t sum_row(kt_part_row_t parts);
    kt_row_t result;
    for (int j = 0; j < KtMaxLayers; j++) begin
      result[j].i = part_sum(parts[j].i);
      result[j].q = part_sum(parts[j].q);
    end
    return result;
  endfunction

  // nbits(fold(value))
  function automatic logic [6:0] fold_bits(wide_t value);
    logic [WideW-1:0] folded;
    logic [6:0] bits;
    folded = value[WideW-1] ? ~value : value;
    bits = '0;
    for (int b = 0; b < WideW; b++) begin
      if (folded[b]) begin
        bits = 7'(b + 1);
      end
    end
    return bits;
  endfunction

  // Hermitian row of P, rounded by nbits - 17. Row i takes P_ij for j >= i
  // and conj(P_ji) below the diagonal, where the conjugate is taken after the
  // rounding, as the triangle above was rounded. With conjugate set the row
  // is conj(P_i), which is column i. The increment is left to sum_row.
  function automatic kt_part_row_t round_row(kt_cp_t raw[KtMaxLayers], logic [KtLayerW-1:0] row,
                                             logic [StepBitsW-1:0] bits, logic [4:0] layers,
                                             logic conjugate);
    kt_part_row_t result;
    int shift;
    shift = int'(bits) - 17;
    for (int j = 0; j < KtMaxLayers; j++) begin
      result[j].i = round_part(wide_t'(raw[j].i), shift);
      result[j].q = flip_part(round_part(wide_t'(raw[j].q), shift), (j < int'(row)) != conjugate);
      if (j == int'(row)) begin
        result[j].q = '0;
      end
      if (j >= int'(layers)) begin
        result[j] = '0;
      end
    end
    return result;
  endfunction

  function automatic kt_cm18_t conj18(kt_cm18_t value);
    kt_cm18_t result;
    result.i = value.i;
    result.q = -value.q;
    return result;
  endfunction

endpackage
