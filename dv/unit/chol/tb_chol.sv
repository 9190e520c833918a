// Testbench of kt_chol against a bit-true reference of the Cholesky inversion arithmetic.
module tb_chol;
  import kt_pkg::*;

  parameter int Cores = 5;
  parameter int Contexts = 3;
  parameter int RandomCases = 400;
  parameter int RateCases8 = 120;
  parameter int RateCases16 = 100;

  localparam int N = KtMaxLayers;
  localparam int WatchdogCycles = 400_000;
  localparam int RateSkip = 20;  // completions ignored while the pipeline fills or drains
  localparam longint MantMax = (64'sd1 <<< 17) - 1;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  kt_mat_if #(.InfoT(kt_gram_info_t)) req ();
  kt_mat_if #(.InfoT(kt_eq_info_t)) rsp ();

  assign rsp.ready = 1'b1;

  kt_chol #(
      .Cores   (Cores),
      .Contexts(Contexts)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req.dst),
      .rsp  (rsp.src)
  );

  // REFERENCE ARITHMETIC
  typedef longint cmat_t[N][N];

  typedef struct {
    int            layers;
    cmat_t         a_re;    // upper triangle of A'
    cmat_t         a_im;
    kt_gram_info_t info;
  } case_t;

  typedef struct {
    int            layers;
    cmat_t         x_re;
    cmat_t         x_im;
    int            xe;
    bit            loaded;
    bit            failed;
    kt_gram_info_t info;
    longint        issued;
  } expect_t;

  function automatic longint rnd(longint value, int shift);
    if (shift > 0) begin
      return (value + (64'sd1 <<< (shift - 1))) >>> shift;
    end
    return value <<< (-shift);
  endfunction

  function automatic longint sat(longint value, int bits);
    longint limit = (64'sd1 <<< (bits - 1)) - 1;
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint fold(longint value);
    return (value >= 0) ? value : -value - 1;
  endfunction

  function automatic int nbits(longint value);
    int count = 0;
    while (value > 0) begin
      count++;
      value = value >>> 1;
    end
    return count;
  endfunction

  function automatic longint rsqrt(longint x);
    real seed = 131072.0 / $sqrt((real'(x >> 11) + 0.5) / 128.0);
    longint y0 = longint'($floor(seed + 0.5));
    longint s;
    longint w;
    longint u;
    longint y;
    if (y0 > (64'sd1 <<< 18) - 1) y0 = (64'sd1 <<< 18) - 1;
    s = (y0 * y0) >> 17;
    w = (x * s) >> 18;
    u = 3 * (64'sd1 <<< 17) - w;
    if (u < 0) u = 0;
    y = (y0 * u) >> 18;
    return (y > (64'sd1 <<< 18) - 1) ? (64'sd1 <<< 18) - 1 : y;
  endfunction

  // one attempt with loading D, returns 0 when a pivot or an M entry is out of range
  function automatic bit attempt(input case_t c, input longint loading, output cmat_t x_re,
                                 output cmat_t x_im, output int xe, output int reason);
    /*verilator no_inline_task*/
    cmat_t l_re, l_im, m_re, m_im, p_re, p_im;
    longint r[N];
    int k_shift[N];
    int u = c.layers;
    int lx;
    int sx;
    reason = 0;
    xe = 0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        l_re[i][j] = 0;
        l_im[i][j] = 0;
        m_re[i][j] = 0;
        m_im[i][j] = 0;
        x_re[i][j] = 0;
        x_im[i][j] = 0;
      end
    end

    // factorization
    for (int j = 0; j < u; j++) begin
      longint sum = c.a_re[j][j] * (64'sd1 <<< 17) + loading * (64'sd1 <<< 17);
      longint d;
      int k = 0;
      for (int q = 0; q < j; q++) begin
        sum -= l_re[j][q] * l_re[j][q] + l_im[j][q] * l_im[j][q];
      end
      d = rnd(sum, 17);
      if (d < 32) begin
        reason = 1;
        return 0;
      end
      if (d > MantMax) d = MantMax;
      while ((d <<< (1 + 2 * k)) < (64'sd1 <<< 16)) k++;
      r[j] = rsqrt(d <<< (1 + 2 * k));
      k_shift[j] = k;
      for (int i = j + 1; i < u; i++) begin
        longint c_re = c.a_re[j][i] * (64'sd1 <<< 17);
        longint c_im = -c.a_im[j][i] * (64'sd1 <<< 17);
        for (int q = 0; q < j; q++) begin
          c_re -= l_re[i][q] * l_re[j][q] + l_im[i][q] * l_im[j][q];
          c_im -= l_im[i][q] * l_re[j][q] - l_re[i][q] * l_im[j][q];
        end
        c_re = rnd(c_re, 17);
        c_im = rnd(c_im, 17);
        l_re[i][j] = sat(rnd(c_re * r[j], 17 - k), 18);
        l_im[i][j] = sat(rnd(c_im * r[j], 17 - k), 18);
      end
    end

    // inversion of L
    for (int j = 0; j < u; j++) begin
      m_re[j][j] = r[j] <<< k_shift[j];
      for (int i = j + 1; i < u; i++) begin
        longint s_re = 0;
        longint s_im = 0;
        for (int q = j; q < i; q++) begin
          s_re += l_re[i][q] * m_re[q][j] - l_im[i][q] * m_im[q][j];
          s_im += l_re[i][q] * m_im[q][j] + l_im[i][q] * m_re[q][j];
        end
        s_re = rnd(s_re, 17);
        s_im = rnd(s_im, 17);
        m_re[i][j] = -rnd(s_re * r[i], 17 - k_shift[i]);
        m_im[i][j] = -rnd(s_im * r[i], 17 - k_shift[i]);
        if (m_re[i][j] > (64'sd1 <<< 25) - 1 || m_re[i][j] < -((64'sd1 <<< 25) - 1) ||
            m_im[i][j] > (64'sd1 <<< 25) - 1 || m_im[i][j] < -((64'sd1 <<< 25) - 1)) begin
          reason = 2;
          return 0;
        end
      end
    end

    // explicit inverse
    lx = 0;
    for (int i = 0; i < u; i++) begin
      for (int j = i; j < u; j++) begin
        p_re[i][j] = 0;
        p_im[i][j] = 0;
        for (int q = j; q < u; q++) begin
          p_re[i][j] += m_re[q][i] * m_re[q][j] + m_im[q][i] * m_im[q][j];
          p_im[i][j] += m_re[q][i] * m_im[q][j] - m_im[q][i] * m_re[q][j];
        end
        if (nbits(fold(p_re[i][j])) > lx) lx = nbits(fold(p_re[i][j]));
        if (nbits(fold(p_im[i][j])) > lx) lx = nbits(fold(p_im[i][j]));
      end
    end
    sx = lx - 17;
    for (int i = 0; i < u; i++) begin
      for (int j = i; j < u; j++) begin
        x_re[i][j] = sat(rnd(p_re[i][j], sx), 18);
        x_im[i][j] = sat(rnd(p_im[i][j], sx), 18);
        x_re[j][i] = x_re[i][j];
        x_im[j][i] = -x_im[i][j];
      end
    end
    xe = sx - 34;
    return 1;
  endfunction

  function automatic expect_t reference(input case_t c, output int reason);
    /*verilator no_inline_task*/
    expect_t e;
    int second;
    e.layers = c.layers;
    e.info   = c.info;
    e.loaded = 0;
    e.failed = 0;
    if (!attempt(c, 0, e.x_re, e.x_im, e.xe, reason)) begin
      e.loaded = 1;
      if (!attempt(c, 512, e.x_re, e.x_im, e.xe, second)) begin
        e.loaded = 0;
        e.failed = 1;
        e.xe = 0;
        for (int i = 0; i < N; i++) begin
          for (int j = 0; j < N; j++) begin
            e.x_re[i][j] = 0;
            e.x_im[i][j] = 0;
          end
        end
      end
    end
    return e;
  endfunction

  // STIMULUS
  localparam real Pi = 3.14159265358979;

  function automatic real gauss();
    real u1 = (real'($urandom_range(1_000_000, 1)) / 1_000_001.0);
    real u2 = (real'($urandom_range(1_000_000, 0)) / 1_000_001.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic kt_gram_info_t random_info(int layers);
    kt_gram_info_t info;
    logic [$bits(kt_gram_info_t)-1:0] bits;
    for (int b = 0; b < $bits(kt_gram_info_t); b += 32) begin
      bits[b+:32] = $urandom();
    end
    info = bits;
    info.flags.layers = 5'(layers);
    return info;
  endfunction

  function automatic longint quantize(real value);
    longint q = longint'($floor(value * 131072.0 + 0.5));
    return sat(q, 18);
  endfunction

  // A' from a channel: Gram matrix plus noise, each layer scaled by a power of two
  // so that its diagonal lies in [1/4, 1)
  // kind 0 random, 1 two nearly equal columns, 2 two equal columns, 3 power spread
  function automatic case_t channel_case(int layers, int antennas, real noise, int kind);
    /*verilator no_inline_task*/
    case_t c;
    real h_re[64][N], h_im[64][N];
    real g_re[N][N], g_im[N][N];
    real scale[N];
    c.layers = layers;
    c.info   = random_info(layers);
    for (int b = 0; b < antennas; b++) begin
      for (int i = 0; i < layers; i++) begin
        real gain = (kind == 3) ? $pow(10.0, -2.0 * real'(i % 3)) : 1.0;
        h_re[b][i] = gauss() * gain;
        h_im[b][i] = gauss() * gain;
      end
    end
    if (layers > 1 && (kind == 1 || kind == 2)) begin
      int first = $urandom_range(layers - 1, 0);
      int second = (first + 1 + $urandom_range(layers - 2, 0)) % layers;
      for (int b = 0; b < antennas; b++) begin
        h_re[b][second] = h_re[b][first] + ((kind == 1) ? 1.0e-4 * gauss() : 0.0);
        h_im[b][second] = h_im[b][first] + ((kind == 1) ? 1.0e-4 * gauss() : 0.0);
      end
    end
    for (int i = 0; i < layers; i++) begin
      for (int j = 0; j < layers; j++) begin
        g_re[i][j] = 0.0;
        g_im[i][j] = 0.0;
        for (int b = 0; b < antennas; b++) begin
          g_re[i][j] += h_re[b][i] * h_re[b][j] + h_im[b][i] * h_im[b][j];
          g_im[i][j] += h_re[b][i] * h_im[b][j] - h_im[b][i] * h_re[b][j];
        end
      end
      g_re[i][i] += noise * real'(antennas);
    end
    for (int i = 0; i < layers; i++) begin
      scale[i] = 1.0;
      while (g_re[i][i] * scale[i] * scale[i] >= 1.0) scale[i] = scale[i] / 2.0;
      while (g_re[i][i] * scale[i] * scale[i] < 0.25) scale[i] = scale[i] * 2.0;
    end
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        c.a_re[i][j] = 0;
        c.a_im[i][j] = 0;
        if (i < layers && j < layers && j >= i) begin
          c.a_re[i][j] = quantize(g_re[i][j] * scale[i] * scale[j]);
          c.a_im[i][j] = (i == j) ? 0 : quantize(g_im[i][j] * scale[i] * scale[j]);
        end
      end
    end
    return c;
  endfunction

  // A' = L L^H from a factor with small diagonal and large entries below it, so that L^-1 grows
  function automatic case_t growth_case(int layers, real diagonal);
    /*verilator no_inline_task*/
    case_t c;
    real f_re[N][N], f_im[N][N];
    c.layers = layers;
    c.info   = random_info(layers);
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        f_re[i][j]   = 0.0;
        f_im[i][j]   = 0.0;
        c.a_re[i][j] = 0;
        c.a_im[i][j] = 0;
      end
    end
    for (int i = 0; i < layers; i++) begin
      f_re[i][i] = diagonal;
      for (int j = 0; j < i; j++) begin
        f_re[i][j] = 0.5 / $sqrt(real'(i));
        f_im[i][j] = 0.1 * gauss() / $sqrt(real'(i));
      end
    end
    for (int i = 0; i < layers; i++) begin
      for (int j = i; j < layers; j++) begin
        real s_re = 0.0;
        real s_im = 0.0;
        for (int q = 0; q <= i; q++) begin
          s_re += f_re[i][q] * f_re[j][q] + f_im[i][q] * f_im[j][q];
          s_im += f_re[i][q] * f_im[j][q] - f_im[i][q] * f_re[j][q];
        end
        c.a_re[i][j] = quantize(s_re);
        c.a_im[i][j] = (i == j) ? 0 : quantize(s_im);
      end
    end
    return c;
  endfunction

  // diagonal values at the edges of the pivot range, optionally with small off-diagonal terms
  function automatic case_t diagonal_case(int layers, bit coupled);
    /*verilator no_inline_task*/
    case_t c;
    longint picks[8] = '{
        MantMax,
        64'sd32768,
        64'sd32,
        64'sd31,
        64'sd0,
        64'sd1,
        MantMax - 511,
        64'sd480
    };
    c.layers = layers;
    c.info   = random_info(layers);
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        c.a_re[i][j] = 0;
        c.a_im[i][j] = 0;
      end
    end
    for (int i = 0; i < layers; i++) begin
      c.a_re[i][i] = ($urandom_range(3, 0) == 0) ? longint'($urandom_range(131071, 0)) :
          picks[$urandom_range(7, 0)];
      if (coupled) begin
        for (int j = i + 1; j < layers; j++) begin
          c.a_re[i][j] = longint'($urandom_range(2000, 0)) - 1000;
          c.a_im[i][j] = longint'($urandom_range(2000, 0)) - 1000;
        end
      end
    end
    return c;
  endfunction

  // indefinite: one strong coupling between two weak layers fails with and without loading
  function automatic case_t indefinite_case(int layers);
    /*verilator no_inline_task*/
    case_t c = channel_case(layers, 4 * layers, 0.01, 0);
    int first = $urandom_range(layers - 2, 0);
    c.a_re[first][first] = 32768;
    c.a_re[first+1][first+1] = 32768;
    c.a_re[first][first+1] = 120000;
    c.a_im[first][first+1] = 0;
    return c;
  endfunction

  // any 18-bit upper triangle
  function automatic case_t raw_case(int layers);
    /*verilator no_inline_task*/
    case_t c;
    c.layers = layers;
    c.info   = random_info(layers);
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        c.a_re[i][j] = 0;
        c.a_im[i][j] = 0;
        if (i < layers && j >= i && j < layers) begin
          c.a_re[i][j] = longint'($urandom_range(262142, 0)) - MantMax;
          c.a_im[i][j] = (i == j) ? 0 : longint'($urandom_range(262142, 0)) - MantMax;
        end
      end
    end
    return c;
  endfunction

  function automatic case_t random_case(int layers, int kind);
    /*verilator no_inline_task*/
    int wide = (layers < 2) ? 2 : layers;
    case (kind)
      0, 1, 2:
      return channel_case(
          layers, layers + $urandom_range(3 * layers, 1), 0.001 * real'($urandom_range(100, 1)), 0
      );
      3: return channel_case(wide, 64, 0.0, 1);
      4: return channel_case(wide, 64, 0.0, 2);
      5: return channel_case(layers, 2 * layers + 2, 0.001, 3);
      6: return diagonal_case(layers, 1'($urandom_range(1, 0)));
      7: return indefinite_case(wide);
      8: return growth_case((layers < 3) ? 3 : layers, 0.004 * real'($urandom_range(10, 1)));
      default: return raw_case(layers);
    endcase
  endfunction

  // well conditioned, so that no retry enters the rate
  function automatic case_t rate_case(int layers);
    /*verilator no_inline_task*/
    return channel_case(layers, 64, 0.01, 0);
  endfunction

  // DRIVER AND MONITOR
  int reason_count[3];
  expect_t expected[64];
  bit outstanding[64];
  int next_slot = 0;
  int sent = 0;
  int received = 0;
  int rows_checked = 0;
  int count_ok = 0;
  int count_loaded = 0;
  int count_failed = 0;
  int layer_seen[N+1];
  int max_in_flight = 0;
  int in_flight = 0;
  bit gaps = 1'b1;
  longint done_cycles[$];

  initial begin
    req.valid = 1'b0;
    req.info  = '0;
    req.slot  = '0;
    req.is_mf = 1'b0;
    req.row   = '0;
    req.last  = 1'b0;
    req.data  = '0;
  end

  // Inputs change one time unit after the rising edge, and ready is sampled at the falling edge,
  // where it already has its value for the next rising edge.
  task automatic send(input case_t c);
    int slot;
    int reason;
    while (outstanding[next_slot]) begin
      @(posedge clk);
      #1;
    end
    slot = next_slot;
    next_slot = (next_slot + 1) % 64;
    expected[slot] = reference(c, reason);
    reason_count[reason]++;
    expected[slot].issued = cycle;
    outstanding[slot] = 1'b1;
    in_flight++;
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    for (int i = 0; i < c.layers; i++) begin
      while (gaps && $urandom_range(
          3, 0
      ) == 0) begin
        req.valid = 1'b0;
        @(posedge clk);
        #1;
      end
      req.valid = 1'b1;
      req.info  = c.info;
      req.slot  = 6'(slot);
      req.row   = KtLayerW'(i);
      req.last  = (i == c.layers - 1);
      for (int j = 0; j < N; j++) begin
        req.data[j].i = KtMantW'(c.a_re[i][j]);
        req.data[j].q = KtMantW'(c.a_im[i][j]);
      end
      @(negedge clk);
      while (!req.ready) @(negedge clk);
      @(posedge clk);
      #1;
    end
    req.valid = 1'b0;
    sent++;
  endtask

  int stream_slot = -1;
  int stream_row = 0;

  always @(posedge clk) begin
    if (rst_n && rsp.valid) begin
      int slot;
      expect_t e;
      slot = int'(rsp.slot);
      if (stream_slot < 0) begin
        if (!outstanding[slot]) $fatal(1, "response for slot %0d that has no request", slot);
        stream_slot = slot;
        stream_row  = 0;
      end
      if (slot != stream_slot) $fatal(1, "slot %0d interleaved with slot %0d", slot, stream_slot);
      e = expected[slot];
      if (int'(rsp.row) != stream_row || rsp.is_mf) begin
        $fatal(1, "slot %0d: row %0d (is_mf %0d), expected row %0d", slot, rsp.row, rsp.is_mf,
               stream_row);
      end
      if (rsp.last != (stream_row == e.layers - 1)) begin
        $fatal(1, "slot %0d: last %0d on row %0d of %0d", slot, rsp.last, stream_row, e.layers);
      end
      if (rsp.info.gram != e.info || rsp.info.loaded != e.loaded || rsp.info.failed != e.failed ||
          int'(rsp.info.inv_exp) != e.xe || rsp.info.promoted) begin
        $fatal(1,
               "slot %0d: info xe %0d loaded %0d failed %0d, expected xe %0d loaded %0d failed %0d",
               slot, rsp.info.inv_exp, rsp.info.loaded, rsp.info.failed, e.xe, e.loaded, e.failed);
      end
      for (int j = 0; j < N; j++) begin
        longint want_re;
        longint want_im;
        want_re = (j < e.layers) ? e.x_re[stream_row][j] : 0;
        want_im = (j < e.layers) ? e.x_im[stream_row][j] : 0;
        if (longint'(rsp.data[j].i) != want_re || longint'(rsp.data[j].q) != want_im) begin
          $fatal(1, "slot %0d U %0d X[%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", slot, e.layers,
                 stream_row, j, longint'(rsp.data[j].i), longint'(rsp.data[j].q), want_re, want_im);
        end
      end
      rows_checked++;
      stream_row++;
      if (rsp.last) begin
        outstanding[slot] = 1'b0;
        in_flight--;
        received++;
        done_cycles.push_back(cycle);
        layer_seen[e.layers]++;
        if (e.failed) count_failed++;
        else if (e.loaded) count_loaded++;
        else count_ok++;
        stream_slot = -1;
      end
    end
  end

  // RATE
  task automatic measure(int layers, int count, output real interval);
    int first_done;
    int start_count = received;
    int loaded_before = count_loaded;
    int failed_before = count_failed;
    gaps = 1'b0;
    done_cycles.delete();
    for (int n = 0; n < count; n++) begin
      send(rate_case(layers));
    end
    while (received < start_count + count) @(posedge clk);
    #1;
    first_done = RateSkip;
    if (count_loaded != loaded_before || count_failed != failed_before) begin
      $fatal(1, "a retry entered the rate measurement");
    end
    interval = real'(done_cycles[count-1-RateSkip] - done_cycles[first_done]) /
        real'(count - 1 - 2 * RateSkip);
    gaps = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    real interval8;
    real interval16;
    bit  rate_check;
    int  random_cases;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    #1;

    // every size, then mixed kinds in flight together
    for (int layers = 1; layers <= N; layers++) begin
      send(random_case(layers, 0));
    end
    // +rate_check runs the throughput phase alone and fails when an interval exceeds C(U)
    rate_check   = $test$plusargs("rate_check");
    random_cases = rate_check ? 0 : RandomCases;
    for (int n = 0; n < random_cases; n++) begin
      send(random_case($urandom_range(N, 1), $urandom_range(9, 0)));
    end
    while (received < sent) @(posedge clk);
    #1;

    // throughput with requests back to back
    measure(8, RateCases8, interval8);
    measure(16, RateCases16, interval16);

    $display("tb_chol: %0d cores x %0d contexts, %0d inverses, %0d rows checked bit-exact", Cores,
             Contexts, received, rows_checked);
    $display(
        "tb_chol: %0d plain, %0d loaded, %0d failed; first attempts failed on a pivot %0d, on M range %0d",
        count_ok, count_loaded, count_failed, reason_count[1], reason_count[2]);
    $display("tb_chol: up to %0d inverses in flight", max_in_flight);
    if (random_cases > 0) begin
      for (int layers = 1; layers <= N; layers++) begin
        if (layer_seen[layers] == 0) $fatal(1, "no inverse of size %0d", layers);
      end
      if (count_loaded == 0 || count_failed == 0 || reason_count[1] == 0 ||
          reason_count[2] == 0) begin
        $fatal(1, "a retry path was not exercised");
      end
    end
    $display(
        "tb_chol: interval per inverse %0.1f cycles at U = 8 (C(U) = 33), %0.1f at U = 16 (C(U) = 82)",
        interval8, interval16);
    if (rate_check && (interval8 > 33.0 || interval16 > 82.0)) begin
      $fatal(1, "interval per inverse above C(U)");
    end
    $display("tb_chol: PASS");
    $finish;
  end

endmodule
