// Testbench of kt_rsqrt, kt_recip and kt_lzc over every legal input.
module tb_common_recip;

  localparam int TAG_WIDTH = 20;
  localparam int DATA_WIDTH = 18;
  localparam int DATA_MAX = (1 << DATA_WIDTH) - 1;
  localparam int RSQRT_FIRST = 1 << 16;
  localparam int RECIP_FIRST = 1 << 17;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  // Error bounds against the exact function, in output LSBs and relative.
  localparam real RSQRT_LSB_BOUND = 24.0;
  localparam real RSQRT_REL_BOUND = 9.0e-5;
  localparam real RECIP_LSB_BOUND = 5.0;
  localparam real RECIP_REL_BOUND = 1.9e-5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en;
  logic in_valid;
  logic [TAG_WIDTH-1:0] in_tag;
  logic [DATA_WIDTH-1:0] rsqrt_in;
  logic [DATA_WIDTH-1:0] recip_in;
  logic rsqrt_valid;
  logic recip_valid;
  logic [TAG_WIDTH-1:0] rsqrt_tag;
  logic [TAG_WIDTH-1:0] recip_tag;
  logic [DATA_WIDTH-1:0] rsqrt_out;
  logic [DATA_WIDTH-1:0] recip_out;

  always #5 clk = !clk;

  kt_rsqrt #(
      .TAG_WIDTH(TAG_WIDTH)
  ) u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_data(rsqrt_in),
      .out_valid(rsqrt_valid),
      .out_tag(rsqrt_tag),
      .out_data(rsqrt_out)
  );

  kt_recip #(
      .TAG_WIDTH(TAG_WIDTH)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_data(recip_in),
      .out_valid(recip_valid),
      .out_tag(recip_tag),
      .out_data(recip_out)
  );

  // REFERENCE ALGORITHMS
  longint rsqrt_table[128];
  longint recip_table[128];

  function automatic longint rsqrt_model(longint x);
    longint y0 = rsqrt_table[x>>11];
    longint s = (y0 * y0) >> 17;
    longint t = (x * s) >> 18;
    longint u = 3 * (1 << 17) - t;
    longint y1;
    if (u < 0) u = 0;
    y1 = (y0 * u) >> 18;
    return (y1 > DATA_MAX) ? DATA_MAX : y1;
  endfunction

  function automatic longint recip_model(longint x);
    longint y0 = recip_table[(x>>10)&127];
    longint t = (x * y0) >> 17;
    longint u = (1 << 19) - t;
    longint y1;
    if (u < 0) u = 0;
    y1 = (y0 * u) >> 18;
    return (y1 > DATA_MAX) ? DATA_MAX : y1;
  endfunction

  // SCOREBOARD
  longint advances;
  longint rsqrt_sent[$];
  longint recip_sent[$];
  longint rsqrt_time[$];
  longint recip_time[$];
  longint recip_tags[$];
  int rsqrt_checked;
  int recip_checked;
  real rsqrt_worst_lsb;
  real rsqrt_worst_rel;
  real recip_worst_lsb;
  real recip_worst_rel;

  task automatic check_rsqrt();
    longint x = rsqrt_sent.pop_front();
    longint sent_at = rsqrt_time.pop_front();
    real exact = 131072.0 / $sqrt(real'(x) / 262144.0);
    real error = real'(rsqrt_out) - exact;
    if (error < 0.0) error = -error;
    if (advances - sent_at != longint'(u_rsqrt.LATENCY)) begin
      $fatal(1, "rsqrt: input %0d came out after %0d advances", x, advances - sent_at);
    end
    if (rsqrt_tag != TAG_WIDTH'(x) || longint'(rsqrt_out) != rsqrt_model(x)) begin
      $fatal(1, "rsqrt: input %0d gave %0d tag %0d, model %0d", x, rsqrt_out, rsqrt_tag,
             rsqrt_model(x));
    end
    if (error > rsqrt_worst_lsb) rsqrt_worst_lsb = error;
    if (error / exact > rsqrt_worst_rel) rsqrt_worst_rel = error / exact;
    rsqrt_checked++;
  endtask

  task automatic check_recip();
    longint x = recip_sent.pop_front();
    longint sent_at = recip_time.pop_front();
    longint tag = recip_tags.pop_front();
    real exact = 262144.0 * 131072.0 / real'(x);
    real error = real'(recip_out) - exact;
    if (error < 0.0) error = -error;
    if (advances - sent_at != longint'(u_recip.LATENCY)) begin
      $fatal(1, "recip: input %0d came out after %0d advances", x, advances - sent_at);
    end
    if (recip_tag != TAG_WIDTH'(tag) || longint'(recip_out) != recip_model(x)) begin
      $fatal(1, "recip: input %0d gave %0d tag %0d, model %0d", x, recip_out, recip_tag,
             recip_model(x));
    end
    if (error > recip_worst_lsb) recip_worst_lsb = error;
    if (error / exact > recip_worst_rel) recip_worst_rel = error / exact;
    recip_checked++;
  endtask

  // STIMULUS
  // One counter sweeps 2^16 to 2^18 - 1 and feeds rsqrt directly. Recip gets
  // the counter with its top bit forced, so it sees every legal input twice.
  longint next_x;
  bit sweep_done;

  always @(negedge clk) begin
    if (!rst_n) begin
      en = 1'b0;
      in_valid = 1'b0;
      next_x = RSQRT_FIRST;
      sweep_done = 1'b0;
      advances = 0;
    end else begin
      en = $urandom_range(7) != 0;
      in_valid = !sweep_done && ($urandom_range(9) != 0);
      rsqrt_in = DATA_WIDTH'(next_x);
      recip_in = DATA_WIDTH'(next_x) | DATA_WIDTH'(RECIP_FIRST);
      in_tag = TAG_WIDTH'(next_x);
      if (en) begin
        advances++;
        if (rsqrt_valid) check_rsqrt();
        if (recip_valid) check_recip();
        if (in_valid) begin
          rsqrt_sent.push_back(next_x);
          rsqrt_time.push_back(advances);
          recip_sent.push_back(longint'(recip_in));
          recip_tags.push_back(next_x);
          recip_time.push_back(advances);
          next_x++;
          sweep_done = next_x > DATA_MAX;
        end
      end
    end
  end

  // LEADING-ZERO COUNT
  logic [39:0] lzc40_in;
  logic [5:0] lzc40_count;
  logic [17:0] lzc18_in;
  logic [4:0] lzc18_count;
  logic [15:0] lzc16_in;
  logic [4:0] lzc16_count;
  logic lzc1_in;
  logic lzc1_count;
  int lzc_checked;

  kt_lzc #(
      .WIDTH(40)
  ) u_lzc40 (
      .in_data(lzc40_in),
      .count  (lzc40_count)
  );

  kt_lzc #(
      .WIDTH(18)
  ) u_lzc18 (
      .in_data(lzc18_in),
      .count  (lzc18_count)
  );

  kt_lzc #(
      .WIDTH(16)
  ) u_lzc16 (
      .in_data(lzc16_in),
      .count  (lzc16_count)
  );

  kt_lzc #(
      .WIDTH(1)
  ) u_lzc1 (
      .in_data(lzc1_in),
      .count  (lzc1_count)
  );

  function automatic int leading_zeros(logic [63:0] value, int width);
    for (int position = width - 1; position >= 0; position--) begin
      if (value[position]) return width - 1 - position;
    end
    return width;
  endfunction

  task automatic check_lzc(logic [63:0] value);
    lzc40_in = value[39:0];
    lzc18_in = value[17:0];
    lzc16_in = value[15:0];
    lzc1_in  = value[0];
    #1;
    if (int'(lzc40_count) != leading_zeros(
            value, 40
        ) || int'(lzc18_count) != leading_zeros(
            value, 18
        ) || int'(lzc16_count) != leading_zeros(
            value, 16
        ) || int'(lzc1_count) != leading_zeros(
            value, 1
        )) begin
      $fatal(1, "lzc: input %h gave %0d %0d %0d %0d", value, lzc40_count, lzc18_count, lzc16_count,
             lzc1_count);
    end
    lzc_checked++;
  endtask

  task automatic run_lzc();
    lzc_checked = 0;
    check_lzc('0);
    for (int position = 0; position < 40; position++) begin
      check_lzc(64'd1 << position);
      check_lzc((64'd1 << position) | ({$urandom(), $urandom()} & ((64'd1 << position) - 1)));
    end
    for (int count = 0; count < 20000; count++) begin
      check_lzc({$urandom(), $urandom()} >> $urandom_range(63));
    end
  endtask

  // SEQUENCE
  initial begin
    for (int k = 0; k < 128; k++) begin
      rsqrt_table[k] = longint'($floor(131072.0 / $sqrt((real'(k) + 0.5) / 128.0) + 0.5));
      recip_table[k] = longint'($floor(262144.0 / (1.0 + (real'(k) + 0.5) / 128.0) + 0.5));
      if (rsqrt_table[k] > DATA_MAX) rsqrt_table[k] = DATA_MAX;
      if (recip_table[k] > DATA_MAX) recip_table[k] = DATA_MAX;
    end
    rsqrt_checked   = 0;
    recip_checked   = 0;
    rsqrt_worst_lsb = 0.0;
    rsqrt_worst_rel = 0.0;
    recip_worst_lsb = 0.0;
    recip_worst_rel = 0.0;

    run_lzc();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (
        int cycle = 0;
        cycle < WATCHDOG_CYCLES && !(sweep_done && rsqrt_sent.size() == 0 && recip_sent.size() == 0);
        cycle++
    ) begin
      @(posedge clk);
    end
    if (!sweep_done || rsqrt_sent.size() != 0 || recip_sent.size() != 0) begin
      $fatal(1, "common_recip: watchdog after %0d cycles", WATCHDOG_CYCLES);
    end
    if (rsqrt_checked != DATA_MAX + 1 - RSQRT_FIRST || recip_checked != rsqrt_checked) begin
      $fatal(1, "common_recip: checked %0d rsqrt and %0d recip results", rsqrt_checked,
             recip_checked);
    end
    $display("rsqrt worst error %.3f LSB, %.3e relative", rsqrt_worst_lsb, rsqrt_worst_rel);
    $display("recip worst error %.3f LSB, %.3e relative", recip_worst_lsb, recip_worst_rel);
    if (rsqrt_worst_lsb > RSQRT_LSB_BOUND || rsqrt_worst_rel > RSQRT_REL_BOUND ||
        recip_worst_lsb > RECIP_LSB_BOUND || recip_worst_rel > RECIP_REL_BOUND) begin
      $fatal(1, "common_recip: error bound exceeded");
    end
    $display("common_recip: PASS, %0d rsqrt and %0d recip results bit-exact, %0d lzc inputs",
             rsqrt_checked, recip_checked, lzc_checked);
    $finish;
  end

endmodule
