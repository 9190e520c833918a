// Testbench of the step sequencer's group plan against a plan made lane by lane.
module tb_sme_plan;
  import kt_pkg::*;
  import kt_sme_step_pkg::*;

  localparam int CountW = StepCountW;
  localparam int MaxReports = 10;

  // REFERENCE
  // Every lane is planned from the lane before it.
  function automatic kt_step_group_t serial_plan(logic [CountW-1:0] row, logic [CountW-1:0] col,
                                                 logic [4:0] layers, logic residual);
    kt_step_group_t plan;
    logic [CountW-1:0] r;
    logic [CountW-1:0] c;
    logic [CountW-1:0] m;
    logic [CountW-1:0] last_col;
    logic split;
    plan = '0;
    plan.first = row == '0 && col == '0;
    split = layers <= 5'(SplitLayers);
    last_col = CountW'(layers) - 1'b1;
    r = row;
    c = col;
    m = last_col - c + (residual ? '0 : r);
    for (int l = 0; l < StepLanes; l++) begin
      plan.row[l] = r[KtLayerW-1:0];
      plan.col[l] = r[0] ? m[KtLayerW-1:0] : c[KtLayerW-1:0];
      plan.ok[l] = r < CountW'(layers) && (split || l < ArrayLanes);
      plan.row_end[l] = c == last_col;
      if (plan.ok[l]) begin
        plan.need_row = r;
        if (plan.row_end[l]) begin
          r = r + 1'b1;
          c = residual ? '0 : r;
          m = last_col;
        end else begin
          c = c + 1'b1;
          m = m - 1'b1;
        end
      end
    end
    plan.next_row = r;
    plan.next_col = c;
    plan.last = r >= CountW'(layers);
    return plan;
  endfunction

  int failures = 0;
  int starts = 0;
  int walks = 0;

  task automatic report(string what);
    failures++;
    if (failures <= MaxReports) begin
      $error("sme_plan: %s", what);
    end
  endtask

  // EVERY START
  // Each start inside a request, where P never starts left of its diagonal,
  // and every start at or past the end of the request.
  task automatic check_starts();
    kt_step_group_t expected;
    kt_step_group_t planned;
    for (int layers = 0; layers <= KtMaxLayers; layers++) begin
      for (int residual = 0; residual < 2; residual++) begin
        for (int row = 0; row < (1 << CountW); row++) begin
          for (int col = 0; col < (1 << CountW); col++) begin
            if (row < layers && (col >= layers || (residual == 0 && col < row))) begin
              continue;
            end
            expected = serial_plan(CountW'(row), CountW'(col), 5'(layers), residual[0]);
            planned = plan_group(CountW'(row), CountW'(col), 5'(layers), residual[0]);
            starts++;
            if (planned !== expected) begin
              report($sformatf("U %0d, %s, start (%0d, %0d): plan %h, lane by lane %h", layers,
                               residual ? "T" : "P", row, col, planned, expected));
            end
          end
        end
      end
    end
  endtask

  // WHOLE REQUESTS
  // The groups of a request cover T, or the upper triangle of P, entry by
  // entry in row order, odd rows backward, and every group but the last is
  // full.
  task automatic walk(int layers, bit residual);
    kt_step_group_t group;
    logic [CountW-1:0] row;
    logic [CountW-1:0] col;
    int lanes;
    int entry;
    int expected_row[$];
    int expected_col[$];
    int filled;
    lanes = (layers <= SplitLayers) ? StepLanes : ArrayLanes;
    for (int i = 0; i < layers; i++) begin
      for (int j = residual ? 0 : i; j < layers; j++) begin
        expected_row.push_back(i);
        expected_col.push_back((i % 2 == 1) ? layers - 1 - j + (residual ? 0 : i) : j);
      end
    end

    row = '0;
    col = '0;
    entry = 0;
    for (int index = 0; index < 200; index++) begin
      group = plan_group(row, col, 5'(layers), residual);
      if (group.first != (index == 0)) begin
        report($sformatf("U %0d, %s, group %0d: first %0b", layers, residual ? "T" : "P", index, group.first));
      end
      filled = 0;
      for (int l = 0; l < StepLanes; l++) begin
        if (!group.ok[l]) begin
          continue;
        end
        if (filled != l) begin
          report($sformatf("U %0d, %s, group %0d: lane %0d after an empty lane", layers,
                           residual ? "T" : "P", index, l));
        end
        filled++;
        if (entry >= expected_row.size()) begin
          report($sformatf("U %0d, %s, group %0d: entry past the end", layers, residual ? "T" : "P", index));
          return;
        end
        if (int'(group.row[l]) != expected_row[entry] || int'(group.col[l]) != expected_col[entry]
            || group.row_end[l] != (entry + 1 == expected_row.size()
                                    || expected_row[entry+1] != expected_row[entry])) begin
          report($sformatf("U %0d, %s, group %0d lane %0d: (%0d, %0d) end %0b, expected entry %0d (%0d, %0d)",
                           layers, residual ? "T" : "P", index, l, group.row[l], group.col[l],
                           group.row_end[l], entry, expected_row[entry], expected_col[entry]));
        end
        entry++;
      end
      if (filled > 0 && int'(group.need_row) != expected_row[entry-1]) begin
        report($sformatf("U %0d, %s, group %0d: need_row %0d", layers, residual ? "T" : "P", index,
                         group.need_row));
      end
      if (group.last != (entry == expected_row.size())) begin
        report($sformatf("U %0d, %s, group %0d: last %0b after %0d of %0d entries", layers,
                         residual ? "T" : "P", index, group.last, entry, expected_row.size()));
      end
      if (!group.last && filled != lanes) begin
        report($sformatf("U %0d, %s, group %0d: %0d entries in a group that is not the last", layers,
                         residual ? "T" : "P", index, filled));
      end
      if (group.last) begin
        walks++;
        return;
      end
      row = group.next_row;
      col = group.next_col;
    end
    report($sformatf("U %0d, %s: no last group", layers, residual ? "T" : "P"));
  endtask

  initial begin
    check_starts();
    for (int layers = 1; layers <= KtMaxLayers; layers++) begin
      walk(layers, 1'b1);
      walk(layers, 1'b0);
    end
    if (failures > 0) begin
      $fatal(1, "sme_plan: %0d mismatches", failures);
    end
    if (starts == 0 || walks != 2 * KtMaxLayers) begin
      $fatal(1, "sme_plan: %0d starts and %0d requests checked", starts, walks);
    end
    $display("sme_plan: %0d starts and %0d requests match", starts, walks);
    $finish;
  end

endmodule
