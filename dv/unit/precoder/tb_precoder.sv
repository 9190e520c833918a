// Testbench of kt_precoder against the bit-true model, with rate and reset figures.
module tb_precoder;
  import kt_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int MaxGroups = 16;
  localparam int MaxRbs = 256;
  localparam int StallPercent = 30;
  localparam int HoldPeriod = 600;  // output windows of a group with stall 2
  localparam int HoldCycles = 500;  // cycles of each window with the output not ready
  localparam int ResetAfter = 1500;  // cycles into the cut group
  localparam int AbortAfter = 400;  // cycles into the aborted group
  localparam int FifoLines = 8;  // lines that may still leave after an abort
  localparam int RateFirst = 2;  // RBs of a rate group left out while the pipeline fills
  localparam int Rate8Limit = 396;  // Gram array cycles per RB at (64, 8)
  localparam int Rate16Limit = 984;  // and at (64, 16)

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [KtTags-1:0] busy_tag;
  logic [KtTags-1:0] drop_tag = '0;
  int cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "precoder: cycle watchdog at %0d cycles", cycle);
    end
  end

  kt_sc_if chan ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) inv ();
  kt_prec_if out ();

  kt_precoder u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .chan    (chan.dst),
      .inv     (inv.dst),
      .out     (out.src),
      .drop_tag(drop_tag),
      .busy_tag(busy_tag)
  );

  // CASES
  string group_name[MaxGroups];
  int group_stall[MaxGroups];
  int group_first[MaxGroups];
  int group_count[MaxGroups];
  int groups = 0;
  int rbs = 0;
  int rb_tag[MaxRbs];
  int rb_index[MaxRbs];
  int rb_antennas[MaxRbs];
  int rb_layers[MaxRbs];
  int rb_exp_h[MaxRbs];
  int rb_inv_exp[MaxRbs];
  int rb_loaded[MaxRbs];
  int rb_failed[MaxRbs];
  int rb_clip[MaxRbs];
  int rb_zero[MaxRbs];
  int rb_header[MaxRbs];
  int rb_layer_exp[MaxRbs][KtMaxLayers];
  int rb_h_first[MaxRbs];
  int rb_x_first[MaxRbs];
  int rb_w_first[MaxRbs];
  int rb_done[MaxRbs];
  int h_val[$];
  int x_val[$];
  int w_val[$];

  task automatic read_values(int fd, int count, ref int values[$], input string path);
    int value;
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%d", value) != 1) begin
        $fatal(1, "precoder: unparsed values in %s", path);
      end
      values.push_back(value);
    end
  endtask

  task automatic read_cases(string path);
    int fd;
    int count;
    string word;
    string kind;
    int unused;
    int scratch[$];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "precoder: cannot open %s", path);
    end
    forever begin
      count = $fscanf(fd, "%s", word);
      if (count != 1 || word == "E") begin
        break;
      end
      if (word == "G") begin
        count = $fscanf(fd, "%s %d %d", group_name[groups], group_stall[groups],
                        group_count[groups]);
        if (count != 3) $fatal(1, "precoder: unparsed group in %s", path);
        group_first[groups] = rbs;
        groups++;
        if (groups == MaxGroups) $fatal(1, "precoder: more than %0d groups in %s", MaxGroups - 1, path);
      end else if (word == "R") begin
        count = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %s", rb_tag[rbs], rb_index[rbs],
                        rb_antennas[rbs], rb_layers[rbs], rb_exp_h[rbs], rb_inv_exp[rbs],
                        rb_loaded[rbs], rb_failed[rbs], rb_clip[rbs], rb_zero[rbs], kind);
        if (count != 11) $fatal(1, "precoder: unparsed RB in %s", path);
        rb_h_first[rbs] = h_val.size();
        rb_x_first[rbs] = x_val.size();
        rb_w_first[rbs] = w_val.size();
        rbs++;
        if (rbs == MaxRbs) $fatal(1, "precoder: more than %0d RBs in %s", MaxRbs - 1, path);
      end else if (word == "N") begin
        scratch.delete();
        read_values(fd, rb_layers[rbs-1] + 1, scratch, path);
        for (int i = 0; i < KtMaxLayers; i++) begin
          rb_layer_exp[rbs-1][i] = i < rb_layers[rbs-1] ? scratch[i] : 0;
        end
      end else if (word == "Q") begin
        scratch.delete();
        read_values(fd, 2, scratch, path);
      end else if (word == "H") begin
        read_values(fd, 2 * rb_layers[rbs-1], h_val, path);
      end else if (word == "X") begin
        read_values(fd, 2 * rb_layers[rbs-1], x_val, path);
      end else if (word == "V") begin
        read_values(fd, 2 * rb_layers[rbs-1], w_val, path);
      end else if (word == "W") begin
        count = $fscanf(fd, "%d %d", rb_header[rbs-1], unused);
        if (count != 2) $fatal(1, "precoder: unparsed header in %s", path);
      end else begin
        $fatal(1, "precoder: unparsed line %s in %s", word, path);
      end
    end
    $fclose(fd);
    if (word != "E" || groups == 0) begin
      $fatal(1, "precoder: %s ends early", path);
    end
  endtask

  // LINK FIELDS
  function automatic kt_sc_flags_t flags_of(int r);
    kt_sc_flags_t flags;
    flags = '0;
    flags.tag = KtTagW'(rb_tag[r]);
    flags.sc = KtScW'(12 * rb_index[r] + 6);
    flags.layers = 5'(rb_layers[r]);
    flags.exp_h = KtBfpExpW'(rb_exp_h[r]);
    flags.zero_column = KtMaxLayers'(rb_zero[r]);
    flags.clip_channel = rb_clip[r] != 0;
    return flags;
  endfunction

  function automatic kt_eq_info_t info_of(int r);
    kt_eq_info_t info;
    info = '0;
    info.gram.flags = flags_of(r);
    for (int i = 0; i < KtMaxLayers; i++) begin
      info.gram.layer_exp[i] = KtLayerExpW'(rb_layer_exp[r][i]);
    end
    info.inv_exp = KtShiftW'(rb_inv_exp[r]);
    info.loaded = rb_loaded[r] != 0;
    info.failed = rb_failed[r] != 0;
    return info;
  endfunction

  // DRIVERS
  bit stall_mode = 0;
  bit hold_mode = 0;
  bit abort_drive = 0;

  task automatic drive_channel(int first, int count);
    for (int r = first; r < first + count && !abort_drive; r++) begin
      int layers;
      layers = rb_layers[r];
      for (int p = 0; p < rb_antennas[r] / 2 && !abort_drive; p++) begin
        while (stall_mode && $urandom_range(99) < StallPercent) begin
          chan.valid <= 1'b0;
          @(posedge clk);
        end
        chan.valid <= 1'b1;
        chan.flags <= flags_of(r);
        chan.pair <= KtAntPairW'(p);
        chan.last <= p == rb_antennas[r] / 2 - 1;
        chan.y <= '0;
        for (int a = 0; a < 2; a++) begin
          for (int j = 0; j < KtMaxLayers; j++) begin
            int base;
            base = rb_h_first[r] + 2 * ((2 * p + a) * layers + j);
            chan.h[a][j].i <= j < layers ? KtIqW'(h_val[base]) : '0;
            chan.h[a][j].q <= j < layers ? KtIqW'(h_val[base+1]) : '0;
          end
        end
        @(posedge clk);
        while (!chan.ready && !abort_drive) begin
          @(posedge clk);
        end
      end
    end
    chan.valid <= 1'b0;
  endtask

  task automatic drive_inverse(int first, int count);
    for (int r = first; r < first + count && !abort_drive; r++) begin
      int layers;
      layers = rb_layers[r];
      for (int j = 0; j < layers && !abort_drive; j++) begin
        while (stall_mode && $urandom_range(99) < StallPercent) begin
          inv.valid <= 1'b0;
          @(posedge clk);
        end
        inv.valid <= 1'b1;
        inv.info <= info_of(r);
        inv.slot <= '0;
        inv.is_mf <= 1'b0;
        inv.row <= KtLayerW'(j);
        inv.last <= j == layers - 1;
        for (int i = 0; i < KtMaxLayers; i++) begin
          int base;
          base = rb_x_first[r] + 2 * (j * layers + i);
          inv.data[i].i <= i < layers ? KtMantW'(x_val[base]) : '0;
          inv.data[i].q <= i < layers ? KtMantW'(x_val[base+1]) : '0;
        end
        @(posedge clk);
        while (!inv.ready && !abort_drive) begin
          @(posedge clk);
        end
      end
    end
    inv.valid <= 1'b0;
  endtask

  // A group with stall 2 holds the output back for most of every window, so the lines back up
  // until the output FIFO is full and the credits run out.
  always @(posedge clk) begin
    if (hold_mode) begin
      out.ready <= (cycle % HoldPeriod) >= HoldCycles;
    end else begin
      out.ready <= !stall_mode || ($urandom_range(99) >= StallPercent);
    end
  end

  // ABORT MONITOR
  int abort_tag = -1;
  int lines_after_abort = 0;
  int lines_before_abort = 0;

  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready && int'(out.tag) == abort_tag) begin
      if (drop_tag[abort_tag]) begin
        lines_after_abort++;
      end else begin
        lines_before_abort++;
      end
    end
  end

  // MONITOR
  int out_fd = 0;
  int next_rb = 0;
  int next_line = 0;
  int mismatches = 0;
  int blocks_checked = 0;
  bit ignore_outputs = 0;
  string current_group = "";

  function automatic logic [KtWrDataW-1:0] expected_line(int r, int line);
    logic [KtWrDataW-1:0] data;
    int layers;
    data = '0;
    layers = rb_layers[r];
    if (line == 0) begin
      data[31:0] = 32'(rb_header[r]);
    end else begin
      for (int w = 0; w < 16; w++) begin
        int n;
        int base;
        n = 16 * (line - 1) + w;
        base = rb_w_first[r] + 2 * n;
        data[32*w+:16] = 16'(w_val[base]);
        data[32*w+16+:16] = 16'(w_val[base+1]);
      end
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready && !ignore_outputs) begin
      int lines;
      logic [KtWrDataW-1:0] want;
      lines = 1 + rb_antennas[next_rb] * rb_layers[next_rb] / 16;
      want = expected_line(next_rb, next_line);
      if (out_fd != 0) begin
        $fwrite(out_fd, "L %s %0d %0d", current_group, rb_index[next_rb], out.line);
        for (int w = 0; w < 16; w++) begin
          $fwrite(out_fd, " %0d", out.data[32*w+:32]);
        end
        $fwrite(out_fd, "\n");
      end
      if (out.data != want || int'(out.line) != next_line || out.last != (next_line == lines - 1)
          || int'(out.tag) != rb_tag[next_rb] || int'(out.rb) != rb_index[next_rb]) begin
        if (mismatches < 10) begin
          $display("precoder: RB %0d line %0d got line %0d last %0b tag %0d rb %0d, data %s",
                   next_rb, next_line, out.line, out.last, out.tag, out.rb,
                   out.data == want ? "equal" : "differs");
        end
        mismatches++;
      end
      if (next_line == lines - 1) begin
        rb_done[next_rb] = cycle;
        blocks_checked++;
        next_rb++;
        next_line = 0;
      end else begin
        next_line++;
      end
    end
  end

  // RESET CHECKS
  int reset_errors = 0;
  bit rst_n_held = 0;

  always @(posedge clk) begin
    if (rst_n && !rst_n_held) begin
      if (out.valid || busy_tag != '0) begin
        $display("precoder: out.valid or busy in the first cycle after reset");
        reset_errors++;
      end
    end
    if (!rst_n && (chan.ready || inv.ready)) begin
      $display("precoder: a link ready during reset");
      reset_errors++;
    end
    rst_n_held <= rst_n;
  end

  // GROUPS
  int failures = 0;
  int rate8 = 0;
  int rate16 = 0;

  function automatic int find_group(string name);
    for (int g = 0; g < groups; g++) begin
      if (group_name[g] == name) return g;
    end
    $fatal(1, "precoder: no group %s", name);
    return 0;
  endfunction

  task automatic run_group(int group);
    int first;
    int count;
    int start;
    first = group_first[group];
    count = group_count[group];
    stall_mode = group_stall[group] != 0;
    hold_mode = group_stall[group] == 2;
    current_group = group_name[group];
    next_rb = first;
    next_line = 0;
    start = cycle;
    fork
      drive_channel(first, count);
      drive_inverse(first, count);
    join
    while (next_rb < first + count) begin
      @(posedge clk);
    end
    hold_mode = 0;
    repeat (4) @(posedge clk);
    if (busy_tag != '0) begin
      $display("precoder: busy after group %s drained", group_name[group]);
      failures++;
    end
    $display("precoder: group %s, %0d RBs in %0d cycles", group_name[group], count, cycle - start);
  endtask

  function automatic int cycles_per_rb(int group);
    int first;
    int last;
    first = group_first[group] + RateFirst;
    last = group_first[group] + group_count[group] - 1;
    return (rb_done[last] - rb_done[first]) / (last - first);
  endfunction

  initial begin
    string dir;
    int after;
    if (!$value$plusargs("cases=%s", dir)) begin
      $fatal(1, "precoder: +cases=DIR missing");
    end
    read_cases({dir, "/cases.txt"});
    out_fd = $fopen({dir, "/output.txt"}, "w");
    chan.valid = 1'b0;
    inv.valid = 1'b0;
    out.ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int g = 0; g < groups; g++) begin
      if (group_name[g] != "abort") begin
        run_group(g);
      end
    end
    rate8 = cycles_per_rb(find_group("rate8"));
    rate16 = cycles_per_rb(find_group("rate16"));
    $fclose(out_fd);
    out_fd = 0;

    // ABORTED JOB
    // The job's tag is dropped partway through its group. Lines already in the
    // output FIFO may still leave, and the unit must drain the rest and then
    // serve the next group normally.
    begin
      int group;
      int waited;
      group = find_group("abort");
      abort_tag = rb_tag[group_first[group]];
      ignore_outputs = 1;
      stall_mode = 1;
      fork
        drive_channel(group_first[group], group_count[group]);
        drive_inverse(group_first[group], group_count[group]);
        begin
          repeat (AbortAfter) @(posedge clk);
          drop_tag[abort_tag] = 1'b1;
        end
      join
      waited = 0;
      while (busy_tag[abort_tag] && waited < 10000) begin
        @(posedge clk);
        waited++;
      end
      if (busy_tag[abort_tag] || lines_after_abort > FifoLines || lines_before_abort == 0) begin
        $display("precoder: aborted job busy %0b, %0d lines before and %0d after the abort",
                 busy_tag[abort_tag], lines_before_abort, lines_after_abort);
        failures++;
      end
      $display("precoder: aborted job idle %0d cycles after its last input, %0d of its lines after",
               waited, lines_after_abort);
      drop_tag = '0;
      ignore_outputs = 0;
      run_group(find_group("after"));
    end

    // RESET IN TRAFFIC
    // The steady group is cut by a reset in mid-RB, and the after group starts
    // in the first cycle after the reset ends.
    ignore_outputs = 1;
    stall_mode = 0;
    fork
      begin
        int steady;
        steady = find_group("steady");
        drive_channel(group_first[steady], group_count[steady]);
      end
      begin
        int steady;
        steady = find_group("steady");
        drive_inverse(group_first[steady], group_count[steady]);
      end
      begin
        repeat (ResetAfter) @(posedge clk);
        abort_drive = 1;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
      end
    join
    abort_drive = 0;
    ignore_outputs = 0;
    after = find_group("after");
    rst_n <= 1'b1;
    run_group(after);
    $display("precoder: reset %0d cycles into the steady group, then the after group", ResetAfter);

    $display("precoder: %0d blocks, %0d mismatches against the bit-true model, %0d reset errors",
             blocks_checked, mismatches, reset_errors);
    $display("precoder: %0d cycles per RB at (64, 8), limit %0d", rate8, Rate8Limit);
    $display("precoder: %0d cycles per RB at (64, 16), limit %0d", rate16, Rate16Limit);
    if (mismatches != 0 || reset_errors != 0) failures++;
    if (rate8 <= 0 || rate8 > Rate8Limit || rate16 <= 0 || rate16 > Rate16Limit) begin
      $display("precoder: below the Gram array's RB rate");
      failures++;
    end
    if (failures != 0) begin
      $fatal(1, "precoder: %0d failures", failures);
    end
    $display("precoder: PASS");
    $finish;
  end

endmodule
