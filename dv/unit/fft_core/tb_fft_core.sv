// FFT core against a direct-form model of the stage arithmetic and a double-precision DFT
module tb_fft_core;
  import blx_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_SYMBOLS = 400;
  localparam real PI = 3.14159265358979323846;
  localparam real DFT_TOLERANCE = 8.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic in_valid;
  logic [4:0] in_index;
  logic in_antenna;
  logic signed [SAMPLE_W-1:0] in_re;
  logic signed [SAMPLE_W-1:0] in_im;
  logic out_valid;
  logic [4:0] out_index;
  logic out_antenna;
  logic signed [RAW_BIN_W-1:0] out_re;
  logic signed [RAW_BIN_W-1:0] out_im;

  blx_fft_core u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_index   (in_index),
      .in_antenna (in_antenna),
      .in_re      (in_re),
      .in_im      (in_im),
      .out_valid  (out_valid),
      .out_index  (out_index),
      .out_antenna(out_antenna),
      .out_re     (out_re),
      .out_im     (out_im)
  );

  // Model of the stage arithmetic
  typedef longint vec_t[32];

  longint tw_cos[32];
  longint tw_sin[32];

  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic int bit_reverse(int value);
    int result = 0;
    for (int b = 0; b < 5; b++) begin
      if (value & (1 << b)) result |= 1 << (4 - b);
    end
    return result;
  endfunction

  function automatic void rotate(inout longint re, inout longint im, input int exponent);
    longint new_re;
    longint new_im;
    new_re = (re * tw_cos[exponent] + im * tw_sin[exponent] + 8192) >>> 14;
    new_im = (im * tw_cos[exponent] - re * tw_sin[exponent] + 8192) >>> 14;
    re = new_re;
    im = new_im;
  endfunction

  // One radix-2 pass over blocks of 2*span, with -j on the later input of odd 2*span blocks
  function automatic void butterflies(inout vec_t re, inout vec_t im, input int span,
                                      input bit minus_j);
    longint p_re, p_im, q_re, q_im, t;
    for (int base = 0; base < 32; base += 2 * span) begin
      for (int m = 0; m < span; m++) begin
        p_re = re[base+m];
        p_im = im[base+m];
        q_re = re[base+m+span];
        q_im = im[base+m+span];
        if (minus_j && ((base / (2 * span)) % 2 == 1)) begin
          t = q_re;
          q_re = q_im;
          q_im = -t;
        end
        re[base+m] = p_re + q_re;
        im[base+m] = p_im + q_im;
        re[base+m+span] = p_re - q_re;
        im[base+m+span] = p_im - q_im;
      end
    end
  endfunction

  // Output in core order: position p holds bin bit_reverse(p)
  function automatic void model_fft(input vec_t x_re, input vec_t x_im, output vec_t y_re,
                                    output vec_t y_im);
    vec_t re = x_re;
    vec_t im = x_im;
    butterflies(re, im, 16, 1'b0);
    butterflies(re, im, 8, 1'b1);
    for (int i = 0; i < 32; i++) begin
      rotate(re[i], im[i], (i % 8) * (((i >> 4) & 1) + 2 * ((i >> 3) & 1)));
    end
    butterflies(re, im, 4, 1'b0);
    butterflies(re, im, 2, 1'b1);
    for (int i = 0; i < 32; i++) begin
      rotate(re[i], im[i], 4 * ((i % 2) * (((i >> 2) & 1) + 2 * ((i >> 1) & 1))));
    end
    butterflies(re, im, 1, 1'b0);
    y_re = re;
    y_im = im;
  endfunction

  // Expected symbols in flight
  typedef struct {
    vec_t re;
    vec_t im;
    vec_t in_re;
    vec_t in_im;
    bit   antenna;
    int   id;
  } symbol_t;

  symbol_t expected[$];
  int errors = 0;
  int symbols_checked = 0;
  int max_dft_error_milli = 0;

  // Compare one symbol's bins with the double-precision DFT
  function automatic void check_dft(symbol_t sym);
    real acc_re, acc_im, angle, err;
    int k;
    for (int p = 0; p < 32; p++) begin
      k = bit_reverse(p);
      acc_re = 0.0;
      acc_im = 0.0;
      for (int n = 0; n < 32; n++) begin
        angle = -2.0 * PI * real'(k * n) / 32.0;
        acc_re += real'(sym.in_re[n]) * $cos(angle) - real'(sym.in_im[n]) * $sin(angle);
        acc_im += real'(sym.in_re[n]) * $sin(angle) + real'(sym.in_im[n]) * $cos(angle);
      end
      err = (real'(sym.re[p]) - acc_re);
      if (err < 0) err = -err;
      if (int'(err * 1000.0) > max_dft_error_milli) max_dft_error_milli = int'(err * 1000.0);
      if (err > DFT_TOLERANCE) begin
        $error("symbol %0d bin %0d: model re %0d, DFT %f", sym.id, k, sym.re[p], acc_re);
      end
      err = (real'(sym.im[p]) - acc_im);
      if (err < 0) err = -err;
      if (int'(err * 1000.0) > max_dft_error_milli) max_dft_error_milli = int'(err * 1000.0);
      if (err > DFT_TOLERANCE) begin
        $error("symbol %0d bin %0d: model im %0d, DFT %f", sym.id, k, sym.im[p], acc_im);
      end
    end
  endfunction

  // Driver
  int symbol_id = 0;

  // One entry per cycle, gaps included
  typedef struct {
    bit valid;
    logic [4:0] index;
    bit antenna;
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } beat_t;

  beat_t stimulus[$];

  always @(posedge clk) begin
    beat_t beat;
    if (stimulus.size() > 0) begin
      beat = stimulus.pop_front();
      in_valid <= beat.valid;
      in_index <= beat.index;
      in_antenna <= beat.antenna;
      in_re <= beat.re;
      in_im <= beat.im;
    end else begin
      in_valid <= 1'b0;
    end
  end

  task automatic send_symbol(input vec_t x_re, input vec_t x_im, input int gap);
    symbol_t sym;
    beat_t   beat;
    sym.in_re = x_re;
    sym.in_im = x_im;
    sym.antenna = 1'($urandom_range(0, 1));
    sym.id = symbol_id++;
    model_fft(x_re, x_im, sym.re, sym.im);
    check_dft(sym);
    expected.push_back(sym);
    beat.valid = 1'b0;
    beat.index = '0;
    beat.antenna = 1'b0;
    beat.re = '0;
    beat.im = '0;
    repeat (gap) stimulus.push_back(beat);
    for (int n = 0; n < 32; n++) begin
      beat.valid = 1'b1;
      beat.index = 5'(n);
      beat.antenna = sym.antenna;
      beat.re = SAMPLE_W'(x_re[n]);
      beat.im = SAMPLE_W'(x_im[n]);
      stimulus.push_back(beat);
    end
    while (stimulus.size() > 64) @(posedge clk);
  endtask

  function automatic longint clamp12(longint value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return value;
  endfunction

  function automatic int random_gap();
    int pick = $urandom_range(0, 9);
    if (pick < 5) return 0;
    if (pick < 8) return $urandom_range(1, 20);
    return $urandom_range(21, 80);
  endfunction

  // Monitor
  int out_position = 0;
  symbol_t current;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (out_position == 0) begin
        if (expected.size() == 0) begin
          $error("output with no symbol in flight");
        end else begin
          current = expected.pop_front();
        end
      end
      if (out_index != 5'(out_position)) begin
        $error("symbol %0d: output index %0d, expected %0d", current.id, out_index, out_position);
      end
      if (out_antenna != current.antenna) begin
        $error("symbol %0d: antenna flag lost", current.id);
      end
      if (longint'(out_re) != current.re[out_position] ||
          longint'(out_im) != current.im[out_position]) begin
        $error("symbol %0d bin %0d: got (%0d, %0d), model (%0d, %0d)", current.id, bit_reverse(
               out_position), out_re, out_im, current.re[out_position], current.im[out_position]);
        errors++;
      end
      out_position = (out_position + 1) % 32;
      if (out_position == 0) symbols_checked++;
    end else if (rst_n && out_position != 0) begin
      $error("symbol %0d: output gap at position %0d", current.id, out_position);
      out_position = 0;
    end
  end

  // Latency of the first sample, against the stated figure
  int first_in_cycle = 0;
  int cycle = 0;
  int measured_latency = -1;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (in_valid && in_index == 0 && first_in_cycle == 0) first_in_cycle = cycle;
    if (out_valid && measured_latency < 0) measured_latency = cycle - first_in_cycle;
  end

  initial begin
    vec_t x_re, x_im;
    real angle;

    for (int e = 0; e < 32; e++) begin
      tw_cos[e] = round_half_up(16384.0 * $cos(2.0 * PI * e / 32.0));
      tw_sin[e] = round_half_up(16384.0 * $sin(2.0 * PI * e / 32.0));
    end

    in_valid = 1'b0;
    in_index = '0;
    in_antenna = 1'b0;
    in_re = '0;
    in_im = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Impulses at every position, full scale
    for (int pos = 0; pos < 32; pos++) begin
      for (int n = 0; n < 32; n++) begin
        x_re[n] = (n == pos) ? ((pos % 2) ? -2048 : 2047) : 0;
        x_im[n] = (n == pos) ? ((pos % 3) ? 2047 : -2048) : 0;
      end
      send_symbol(x_re, x_im, (pos % 4 == 0) ? 7 : 0);
    end

    // Tones at every bin, one at full scale and one in saturated square form
    for (int k = 0; k < 32; k++) begin
      for (int n = 0; n < 32; n++) begin
        angle   = 2.0 * PI * real'(k * n) / 32.0;
        x_re[n] = clamp12(round_half_up(2047.0 * $cos(angle)));
        x_im[n] = clamp12(round_half_up(2047.0 * $sin(angle)));
      end
      send_symbol(x_re, x_im, random_gap());
      for (int n = 0; n < 32; n++) begin
        angle   = 2.0 * PI * real'(k * n) / 32.0;
        x_re[n] = ($cos(angle) >= 0.0) ? 2047 : -2048;
        x_im[n] = ($sin(angle) >= 0.0) ? 2047 : -2048;
      end
      send_symbol(x_re, x_im, 0);
    end

    // Full-scale constants and alternations
    for (int pattern = 0; pattern < 6; pattern++) begin
      for (int n = 0; n < 32; n++) begin
        case (pattern)
          0: begin
            x_re[n] = -2048;
            x_im[n] = -2048;
          end
          1: begin
            x_re[n] = 2047;
            x_im[n] = 2047;
          end
          2: begin
            x_re[n] = (n % 2) ? -2048 : 2047;
            x_im[n] = (n % 2) ? 2047 : -2048;
          end
          3: begin
            x_re[n] = (n % 4 < 2) ? -2048 : 2047;
            x_im[n] = -2048;
          end
          4: begin
            x_re[n] = -2048;
            x_im[n] = (n % 2) ? -2048 : 2047;
          end
          default: begin
            x_re[n] = (n < 16) ? 2047 : -2048;
            x_im[n] = (n < 16) ? -2048 : 2047;
          end
        endcase
      end
      send_symbol(x_re, x_im, random_gap());
    end

    // Random symbols at random levels
    for (int s = 0; s < RANDOM_SYMBOLS; s++) begin
      automatic int shift = $urandom_range(0, 11);
      for (int n = 0; n < 32; n++) begin
        x_re[n] = longint'($signed(12'($urandom()))) >>> shift;
        x_im[n] = longint'($signed(12'($urandom()))) >>> shift;
      end
      send_symbol(x_re, x_im, random_gap());
    end

    while (stimulus.size() > 0) @(posedge clk);
    repeat (200) @(posedge clk);
    if (expected.size() != 0) $error("%0d symbols never left the core", expected.size());
    if (symbols_checked != symbol_id)
      $error("checked %0d of %0d symbols", symbols_checked, symbol_id);
    $display("symbols %0d, latency %0d cycles, worst DFT difference %0d.%03d", symbols_checked,
             measured_latency, max_dft_error_milli / 1000, max_dft_error_milli % 1000);
    if (errors == 0 && symbols_checked == symbol_id) $display("TEST PASSED");
    $finish;
  end

endmodule
