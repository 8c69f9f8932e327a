// Decision unit: hard decision and bin test against a model of the equalizer section
module tb_eq_decision;
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import eq_model_pkg::NUM_DATA;
  import dec_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_SYMBOLS = 3000;
  localparam int MAX_SHIFT = 7;
  // Largest combined CSI and signal the combiner can send
  localparam longint CSI_MAX = (longint'(1) << 29) + 1;
  localparam longint SIG_MAX = (longint'(1) << 34) - 1;
  localparam longint SIG_MIN = -(longint'(1) << 34);

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  logic          comb_dec_valid;
  logic          comb_dec_first;
  blx_eq_comb_t  comb_dec_term;
  blx_eq_test_t  comb_dec_test;
  logic          dec_mmse_valid;
  logic          dec_mmse_over;
  blx_eq_point_t dec_mmse_point;

  blx_eq_decision u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .comb_dec_valid(comb_dec_valid),
      .comb_dec_first(comb_dec_first),
      .comb_dec_term (comb_dec_term),
      .comb_dec_test (comb_dec_test),
      .dec_mmse_valid(dec_mmse_valid),
      .dec_mmse_over (dec_mmse_over),
      .dec_mmse_point(dec_mmse_point)
  );

  // One bin as sent, with what the model expects of it
  typedef struct {
    string       label;
    longint      csi;
    longint      n_re;
    longint      n_im;
    bit          mod16;
    int          bin;
    bit          enable;
    int          shift;
    dec_result_s expected;
    longint      sent_cycle;
  } bin_case_s;

  dec_model  model;
  bin_case_s pending[$];
  bin_case_s symbol_bins[$];
  int        errors = 0;
  int        checked = 0;
  int        over_count = 0;
  int        directed = 0;
  int        class_seen[2][3];
  int        latency = -1;
  // Cycles to wait for the last decisions, longer than the whole equalizer path
  localparam int DRAIN_CYCLES = 40;
  // Errors of the limit cases stay inside the saturation of e_s
  localparam longint ERROR_LIMIT = 8192;
  // Every limit lies below 2^25, as the bin test says
  localparam longint LIMIT_BOUND = longint'(1) << 25;

  // Coverage of the decision regions and the two sides of the limit, by case group
  int        region_hits[string];

  function automatic void mark(string what);
    if (!region_hits.exists(what)) region_hits[what] = 0;
    region_hits[what]++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Driver: symbols of 20 items on consecutive cycles, data bin 0 first

  task automatic send_symbol(input bin_case_s items[$], input int gap);
    for (int j = 0; j < NUM_DATA; j++) begin
      bin_case_s item = items[j];
      item.bin = j;
      item.expected = model.decide(item.csi, item.n_re, item.n_im, item.mod16, j, item.enable,
                                   item.shift);
      @(negedge clk);
      comb_dec_valid        = 1'b1;
      comb_dec_first        = (j == 0);
      comb_dec_term.csi     = EQ_COMB_C_W'(item.csi);
      comb_dec_term.re      = EQ_COMB_U_W'(item.n_re);
      comb_dec_term.im      = EQ_COMB_U_W'(item.n_im);
      comb_dec_test.mod16   = item.mod16;
      comb_dec_test.enable  = item.enable;
      comb_dec_test.shift   = ERASE_SHIFT_W'(item.shift);
      item.sent_cycle       = cycle;
      pending.push_back(item);
    end
    @(negedge clk);
    comb_dec_valid = 1'b0;
    comb_dec_first = 1'b0;
    comb_dec_term  = blx_eq_comb_t'({$urandom, $urandom, $urandom});
    comb_dec_test  = blx_eq_test_t'($urandom);
    repeat (gap) @(negedge clk);
  endtask

  // Bins are collected by the cases and sent 20 at a time, each with its own data bin index
  task automatic queue_bin(input string label, input longint csi, input longint n_re,
                           input longint n_im, input bit mod16, input int bin, input bit enable,
                           input int shift);
    bin_case_s item;
    item.label  = label;
    item.csi    = csi;
    item.n_re   = n_re;
    item.n_im   = n_im;
    item.mod16  = mod16;
    item.bin    = bin;
    item.enable = enable;
    item.shift  = shift;
    directed++;
    // A symbol carries one set of settings
    if (symbol_bins.size() > 0 && (symbol_bins[0].mod16 != mod16 ||
                                   symbol_bins[0].enable != enable ||
                                   symbol_bins[0].shift != shift)) begin
      flush_symbol(symbol_bins[0].mod16, symbol_bins[0].enable, symbol_bins[0].shift);
    end
    // A case names its data bin, so it waits for that slot of a symbol
    while (symbol_bins.size() < bin) symbol_bins.push_back(filler(mod16, enable, shift));
    if (symbol_bins.size() > bin) begin
      flush_symbol(mod16, enable, shift);
      while (symbol_bins.size() < bin) symbol_bins.push_back(filler(mod16, enable, shift));
    end
    symbol_bins.push_back(item);
    if (symbol_bins.size() == NUM_DATA) flush_symbol(mod16, enable, shift);
  endtask

  // A plain bin near its point, to fill the slots around a directed case
  function automatic bin_case_s filler(bit mod16, bit enable, int shift);
    bin_case_s item;
    longint c = longint'($urandom_range(1 << 20, 1 << 26));
    item.label  = "filler";
    item.csi    = c;
    item.n_re   = (c * ($urandom_range(1) ? 2896 : -2896)) >>> 12;
    item.n_im   = (c * ($urandom_range(1) ? 2896 : -2896)) >>> 12;
    item.mod16  = mod16;
    item.bin    = 0;
    item.enable = enable;
    item.shift  = shift;
    return item;
  endfunction

  task automatic flush_symbol(input bit mod16, input bit enable, input int shift);
    bin_case_s items[$];
    if (symbol_bins.size() == 0) return;
    while (symbol_bins.size() < NUM_DATA) symbol_bins.push_back(filler(mod16, enable, shift));
    // Within a symbol the settings are those of its first bin
    for (int j = 1; j < NUM_DATA; j++) begin
      symbol_bins[j].mod16  = symbol_bins[0].mod16;
      symbol_bins[j].enable = symbol_bins[0].enable;
      symbol_bins[j].shift  = symbol_bins[0].shift;
    end
    items = symbol_bins;
    symbol_bins.delete();
    send_symbol(items, $urandom_range(3));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Monitor

  function automatic string describe(bin_case_s item);
    return $sformatf(
        "%s: csi %0d n (%0d, %0d) %s bin %0d enable %0b t %0d", item.label, item.csi, item.n_re,
        item.n_im, item.mod16 ? "16-QAM" : "QPSK", item.bin, item.enable, item.shift);
  endfunction

  always @(negedge clk) begin
    if (rst_n && dec_mmse_valid === 1'b1) begin
      if (pending.size() == 0) begin
        errors++;
        $error("decision with no bin pending");
      end else begin
        automatic bin_case_s item = pending.pop_front();
        automatic dec_result_s r = item.expected;
        bit point_ok;
        checked++;
        point_ok = dec_mmse_point.re_negative === r.re_negative &&
            dec_mmse_point.im_negative === r.im_negative;
        // The outer flags name a 16-QAM level; a QPSK point has none
        if (item.mod16) begin
          point_ok = point_ok && dec_mmse_point.re_outer === r.re_outer &&
              dec_mmse_point.im_outer === r.im_outer;
        end
        if (!point_ok || dec_mmse_over !== r.over) begin
          errors++;
          $error(
              "%s: point %b over %b, expected point %b%b%b%b over %b (g %0d c_s %0d e (%0d, %0d) A %0d limit %0d class %0d)",
              describe(item), dec_mmse_point, dec_mmse_over, r.re_negative, r.re_outer,
              r.im_negative, r.im_outer, r.over, r.scale, r.c_scaled, r.error_re, r.error_im,
              r.power, r.limit, r.point_class);
        end
        // The equalizer section gives no latency of its own to the unit, only that it runs
        // beside the division, so every bin must take the same time as the first
        if (latency < 0) latency = int'(cycle - item.sent_cycle);
        if (cycle - item.sent_cycle != latency || latency < 1) begin
          errors++;
          $error("%s: decision %0d cycles after its bin, the first took %0d", describe(item),
                 cycle - item.sent_cycle, latency);
        end
        if (r.limit >= LIMIT_BOUND) begin
          errors++;
          $error("%s: model limit %0d not below 2^25", describe(item), r.limit);
        end
        if (r.over) over_count++;
        class_seen[item.mod16][r.point_class]++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Directed cases

  // The signal whose scaled component is v, with random bits below the scale
  function automatic longint signal_of(longint v, int g);
    longint low = (g > 0) ? longint'({$urandom, $urandom}) & ((longint'(1) << g) - 1) : 0;
    return (v <<< g) + low;
  endfunction

  // Each side of every decision threshold and exactly on it, and on each point, for one CSI
  task automatic levels_for(input longint csi, input int bin);
    longint c_s, x_q, x_i, x_m, x_o;
    int g;
    longint other;
    longint qpsk_values[$];
    longint qam_values[$];
    model.levels(csi, c_s, g, x_q, x_i, x_m, x_o);
    qpsk_values = '{-x_q - 1, -x_q, -1, 0, 1, x_q, x_q + 1};
    qam_values = '{
        -x_o - 1, -x_o, -x_m - 1, -x_m, -x_m + 1, -x_i, -1, 0, 1, x_i, x_m - 1, x_m, x_m + 1,
        x_o, x_o + 1
    };
    foreach (qpsk_values[i]) begin
      other = qpsk_values[(i + 3) % qpsk_values.size()];
      queue_bin($sformatf("QPSK level case %0d", i), csi, signal_of(qpsk_values[i], g),
                signal_of(other, g), 1'b0, bin, 1'b1, $urandom_range(MAX_SHIFT));
      queue_bin($sformatf("QPSK level case %0d, swapped", i), csi, signal_of(other, g),
                signal_of(qpsk_values[i], g), 1'b0, bin, 1'b1, $urandom_range(MAX_SHIFT));
    end
    foreach (qam_values[i]) begin
      other = qam_values[(i + 5) % qam_values.size()];
      queue_bin($sformatf("16-QAM level case %0d", i), csi, signal_of(qam_values[i], g),
                signal_of(other, g), 1'b1, bin, 1'b1, $urandom_range(MAX_SHIFT));
      queue_bin($sformatf("16-QAM level case %0d, swapped", i), csi, signal_of(other, g),
                signal_of(qam_values[i], g), 1'b1, bin, 1'b1, $urandom_range(MAX_SHIFT));
    end
    mark("levels");
  endtask

  function automatic longint isqrt(longint value);
    longint root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Errors (e_re, e_im) within [low, high) each with e_re^2 + e_im^2 exactly target
  function automatic bit split_power(longint target, longint low, longint high,
                                     output longint e_re, output longint e_im);
    longint start = isqrt(target);
    for (longint a = start; a >= 0 && start - a < 20000; a--) begin
      longint rest = target - a * a;
      longint b = isqrt(rest);
      if (b * b == rest) begin
        longint pairs[4][2] = '{'{a, b}, '{b, a}, '{-a, b}, '{a, -b}};
        foreach (pairs[k]) begin
          if (pairs[k][0] >= low && pairs[k][0] < high && pairs[k][1] >= low &&
              pairs[k][1] < high) begin
            e_re = pairs[k][0];
            e_im = pairs[k][1];
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  // Squared error exactly on the limit and one above it, for one modulation, class and shift.
  // The point is the positive one of its class, and the errors keep the decision there.
  task automatic limit_pair(input bit mod16, input int point_class, input int shift);
    for (int attempt = 0; attempt < 400; attempt++) begin
      int bin = $urandom_range(NUM_DATA - 1);
      int q = mod16 && point_class < 2 ? $urandom_range(26, 30) : $urandom_range(12, 30);
      longint csi = (longint'(1) << (q - 1)) | (longint'({$urandom, $urandom}) &
                                                ((longint'(1) << (q - 1)) - 1));
      longint c_s, x_q, x_i, x_m, x_o, limit;
      longint base_re, base_im, low_re, high_re, low_im, high_im;
      longint e_re[2], e_im[2];
      bit found = 1;
      int g;
      if (csi > CSI_MAX) csi = CSI_MAX;
      model.levels(csi, c_s, g, x_q, x_i, x_m, x_o);
      limit = (c_s * model.factor[bin][point_class] * (longint'(1) << shift)) >> 12;
      // Point and the range of errors that keeps it, per component
      if (!mod16) begin
        base_re = x_q;
        base_im = x_q;
        low_re  = -x_q;
        high_re = ERROR_LIMIT;
      end else begin
        base_re = (point_class >= 1) ? x_o : x_i;
        base_im = (point_class == 2) ? x_o : x_i;
        low_re  = (point_class >= 1) ? x_m - x_o : -x_i;
        high_re = (point_class >= 1) ? ERROR_LIMIT : x_m - x_i;
      end
      low_im  = (mod16 && point_class < 2) ? -x_i : low_re;
      high_im = (mod16 && point_class < 2) ? x_m - x_i : high_re;
      // A common range for both components keeps the search simple
      if (low_im > low_re) low_re = low_im;
      if (high_im < high_re) high_re = high_im;
      for (int side = 0; side < 2; side++) begin
        if (!split_power(limit + side, low_re, high_re, e_re[side], e_im[side])) found = 0;
      end
      if (!found) continue;
      for (int side = 0; side < 2; side++) begin
        queue_bin($sformatf("limit %s class %0d t %0d, error %s", mod16 ? "16-QAM" : "QPSK",
                            point_class, shift, side ? "one above" : "on the limit"), csi,
                  signal_of(base_re + e_re[side], g), signal_of(base_im + e_im[side], g), mod16,
                  bin, 1'b1, shift);
        // The same bin with the test off never fails
        queue_bin("limit with the test off", csi, signal_of(base_re + e_re[side], g),
                  signal_of(base_im + e_im[side], g), mod16, bin, 1'b0, shift);
      end
      // And one below, where a sum of two squares exists
      if (split_power(limit - 1, low_re, high_re, e_re[0], e_im[0])) begin
        queue_bin("limit, error one below", csi, signal_of(base_re + e_re[0], g),
                  signal_of(base_im + e_im[0], g), mod16, bin, 1'b1, shift);
      end
      mark($sformatf("limit %0d %0d %0d", mod16, point_class, shift));
      return;
    end
    errors++;
    $error("no CSI found whose limit is a sum of two squares for %s class %0d t %0d",
           mod16 ? "16-QAM" : "QPSK", point_class, shift);
  endtask

  // Ends of the ranges: the largest CSI, no CSI, a zero numerator and saturated errors
  task automatic extremes();
    longint csis[$] = '{0, 1, 7, 8, 15, 16, 4095, 4096, CSI_MAX - 1, CSI_MAX};
    foreach (csis[i]) begin
      for (int mod16 = 0; mod16 < 2; mod16++) begin
        queue_bin("zero numerator", csis[i], 0, 0, mod16[0], $urandom_range(NUM_DATA - 1), 1'b1,
                  $urandom_range(MAX_SHIFT));
        queue_bin("largest numerator", csis[i], SIG_MAX, SIG_MIN, mod16[0],
                  $urandom_range(NUM_DATA - 1), 1'b1, $urandom_range(MAX_SHIFT));
        queue_bin("smallest numerator", csis[i], SIG_MIN, SIG_MAX, mod16[0],
                  $urandom_range(NUM_DATA - 1), 1'b1, $urandom_range(MAX_SHIFT));
        queue_bin("saturated numerator, test off", csis[i], SIG_MAX, SIG_MAX, mod16[0],
                  $urandom_range(NUM_DATA - 1), 1'b0, $urandom_range(MAX_SHIFT));
        queue_bin("numerator on the point", csis[i], (csis[i] * 3886) >>> 12,
                  -((csis[i] * 3886) >>> 12), mod16[0], $urandom_range(NUM_DATA - 1), 1'b1,
                  $urandom_range(MAX_SHIFT));
      end
    end
    mark("extremes");
  endtask

  // A bin sent with every data bin index, so every row of the factor table is used
  task automatic every_row();
    for (int j = 0; j < NUM_DATA; j++) begin
      for (int mod16 = 0; mod16 < 2; mod16++) begin
        for (int point_class = (mod16 ? 0 : 1); point_class < (mod16 ? 3 : 2); point_class++) begin
          longint csi = longint'($urandom_range(1 << 24, 1 << 28));
          longint c_s, x_q, x_i, x_m, x_o, limit;
          int g;
          longint e;
          model.levels(csi, c_s, g, x_q, x_i, x_m, x_o);
          limit = (c_s * model.factor[j][point_class] * 8) >> 12;
          e = isqrt(limit / 2);
          // An error just under and just over the limit on both components
          for (int side = 0; side < 2; side++) begin
            longint value = e + side;
            longint point_re = !mod16 ? x_q : (point_class >= 1 ? x_o : x_i);
            longint point_im = !mod16 ? x_q : (point_class == 2 ? x_o : x_i);
            queue_bin($sformatf("factor row %0d", j), csi, signal_of(point_re + value, g),
                      signal_of(point_im - value, g), mod16[0], j, 1'b1, 3);
          end
        end
      end
    end
    mark("rows");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random items: noisy points at every CSI length, and arbitrary numerators

  function automatic bin_case_s random_bin(bit mod16, bit enable, int shift);
    bin_case_s item;
    int q = $urandom_range(30);
    longint csi = (q == 0) ? 0 : (longint'(1) << (q - 1)) |
        (longint'({$urandom, $urandom}) & ((longint'(1) << (q - 1)) - 1));
    if (csi > CSI_MAX) csi = CSI_MAX;
    item.label  = "random";
    item.csi    = csi;
    item.mod16  = mod16;
    item.enable = enable;
    item.shift  = shift;
    if ($urandom_range(9) == 0) begin
      item.n_re = $signed({$urandom, $urandom}) >>> $urandom_range(29, 63);
      item.n_im = $signed({$urandom, $urandom}) >>> $urandom_range(29, 63);
    end else begin
      // n = c X + noise of power c s in real units, 12 fraction bits
      real c_real = real'(csi) / 4096.0;
      real spread = $sqrt(c_real * (2.0 ** $urandom_range(0, 12))) / $sqrt(2.0);
      real x_re, x_im;
      if (mod16) begin
        x_re = real'(2 * int'($urandom_range(3)) - 3) / $sqrt(10.0);
        x_im = real'(2 * int'($urandom_range(3)) - 3) / $sqrt(10.0);
      end else begin
        x_re = ($urandom_range(1) ? 1.0 : -1.0) / $sqrt(2.0);
        x_im = ($urandom_range(1) ? 1.0 : -1.0) / $sqrt(2.0);
      end
      item.n_re = longint'($floor((c_real * x_re + spread * gaussian()) * 4096.0));
      item.n_im = longint'($floor((c_real * x_im + spread * gaussian()) * 4096.0));
      if (item.n_re > SIG_MAX) item.n_re = SIG_MAX;
      if (item.n_re < SIG_MIN) item.n_re = SIG_MIN;
      if (item.n_im > SIG_MAX) item.n_im = SIG_MAX;
      if (item.n_im < SIG_MIN) item.n_im = SIG_MIN;
    end
    return item;
  endfunction

  function automatic real gaussian();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  task automatic random_symbols(input int count, input int gap_max);
    for (int s = 0; s < count; s++) begin
      bin_case_s items[$];
      bit mod16 = $urandom_range(1);
      bit enable = $urandom_range(3) != 0;
      int shift = $urandom_range(MAX_SHIFT);
      for (int j = 0; j < NUM_DATA; j++) items.push_back(random_bin(mod16, enable, shift));
      send_symbol(items, (gap_max > 0) ? $urandom_range(gap_max) : 0);
    end
  endtask

  task automatic drain();
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d bins never left the decision unit", pending.size());
      pending.delete();
    end
  endtask

  // ---------------------------------------------------------------------------------------------

  // The factor table of the model against the example of the bin test section
  task automatic check_factor_example();
    longint example[3] = '{5034, 8785, 12537};
    longint smallest = 1 << 20, largest = 0;
    for (int m = 0; m < NUM_CLASSES; m++) begin
      if (model.factor[0][m] != example[m]) begin
        errors++;
        $error("model factor F[0][%0d] = %0d, the specification gives %0d", m, model.factor[0][m],
               example[m]);
      end
    end
    for (int j = 0; j < NUM_DATA; j++) begin
      for (int m = 0; m < NUM_CLASSES; m++) begin
        if (model.factor[j][m] < smallest) smallest = model.factor[j][m];
        if (model.factor[j][m] > largest) largest = model.factor[j][m];
      end
    end
    if (smallest != 4785 || largest != 12537) begin
      errors++;
      $error("model factors span %0d to %0d, the specification gives 4785 to 12537", smallest,
             largest);
    end
  endtask

  initial begin
    int shift;
    automatic longint level_csis[$] = '{1, 8, 9, 100, 4096, 65535, 1 << 20, 3 << 22, 1 << 27, CSI_MAX};
    model = new();
    comb_dec_valid = 1'b0;
    comb_dec_first = 1'b0;
    comb_dec_term  = '0;
    comb_dec_test  = '0;
    check_factor_example();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Decision levels at CSI lengths of every scale, including scales 0 and 13
    foreach (level_csis[i]) levels_for(level_csis[i], $urandom_range(NUM_DATA - 1));
    for (int q = 1; q <= 30; q++) begin
      automatic longint csi = (longint'(1) << (q - 1)) | (longint'($urandom) & ((longint'(1) << (q - 1)) - 1));
      if (csi > CSI_MAX) csi = CSI_MAX;
      levels_for(csi, $urandom_range(NUM_DATA - 1));
    end
    flush_symbol(1'b0, 1'b1, 0);

    // The limit compare on each side for every shift, modulation and point class
    for (shift = 0; shift <= MAX_SHIFT; shift++) begin
      limit_pair(1'b0, 1, shift);
      for (int point_class = 0; point_class < NUM_CLASSES; point_class++) begin
        limit_pair(1'b1, point_class, shift);
      end
    end
    flush_symbol(1'b0, 1'b1, 0);

    extremes();
    flush_symbol(1'b0, 1'b1, 0);
    every_row();
    flush_symbol(1'b0, 1'b1, 0);
    drain();

    // Random symbols back to back, then with gaps
    random_symbols(RANDOM_SYMBOLS, 0);
    random_symbols(RANDOM_SYMBOLS / 2, 12);
    drain();

    // Reset between symbols, then traffic again
    random_symbols(3, 0);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    pending.delete();
    repeat (3) @(negedge clk);
    if (dec_mmse_valid !== 1'b0) begin
      errors++;
      $error("decision valid during reset");
    end
    rst_n = 1'b1;
    random_symbols(20, 2);
    drain();

    $display("%0d decisions checked (%0d directed bins), %0d over the limit, latency %0d cycles",
             checked, directed, over_count, latency);
    $display("points by class: QPSK %0d, 16-QAM %0d %0d %0d", class_seen[0][1], class_seen[1][0],
             class_seen[1][1], class_seen[1][2]);
    if (region_hits.size() != 3 + 8 * 4) begin
      errors++;
      $error("%0d of the %0d directed groups ran", region_hits.size(), 3 + 8 * 4);
    end
    if (errors == 0 && checked > RANDOM_SYMBOLS * NUM_DATA) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
