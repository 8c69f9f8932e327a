// Sync-symbol transmitter and channel for the acquisition pool testbench
package acq_tx_pkg;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 1.536e6;
  localparam int WINDOW = 64;
  localparam int TX_LEN = 200;
  // Sync body in the sent symbols: guard symbol 40 to 79, sync prefix 80 to 87
  localparam int SYNC_BODY_START = 88;
  localparam real SIDELOBE_FADE = 0.75;

  // The search's 13-sample reference q[0] to q[12], from the acquisition section's table
  localparam int REFERENCE_TAPS = 13;
  localparam int REFERENCE_RE[REFERENCE_TAPS] = '{4, -5, -5, 4, 2, 4, 2, -5, -4, -1, 5, 2, -2};
  localparam int REFERENCE_IM[REFERENCE_TAPS] = '{7, 6, 3, -1, 0, 6, -4, -4, 7, -2, -7, -3, -4};

  // Sync body bins -12..-1 and 1..12, energy on the even bins only
  localparam int SYNC_RE[24] = '{
      1,
      0,
      1,
      0,
      -1,
      0,
      1,
      0,
      -1,
      0,
      -1,
      0,
      0,
      1,
      0,
      -1,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      1
  };
  localparam int SYNC_IM[24] = '{
      1,
      0,
      -1,
      0,
      1,
      0,
      -1,
      0,
      1,
      0,
      1,
      0,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      1,
      0,
      -1,
      0,
      1
  };

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom) / 4294967296.0;
  endfunction

  function automatic int quantize(real value);
    int rounded;
    rounded = int'($floor(value + 0.5));
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  // One search: what was sent and what the window holds
  class acq_case;
    int id;
    int build;
    int link;
    int lag;
    real cfo_hz;
    real snr_db;
    bit two_path;
    int path_delay;
    real path_gain = 0.5;
    int antenna_skew;
    bit noise_only;
    bit attenuated;
    bit not_intact;
    // The ingest rewrites words of the window while the search reads it
    bit rewritten;
    bit noiseless;
    // Three equal copies of the reference 16 samples apart instead of the sent symbols
    // (build_repeated_body())
    bit repeated_body;
    real body_scale;
    // +1 or -1 plants a sidelobe 16 lags after or before the path that outranks it (build())
    int sidelobe;
    bit cold;
    int cold_round;
    int freq;
    int cfo_norm;
    int threshold;
    int gain;
    real amplitude;
    int win_start;
    int num_antennas;
    logic [23:0] window[2][WINDOW];
  endclass

  class acq_sync_tx;
    real cos_table[32];
    real sin_table[32];

    function new();
      for (int m = 0; m < 32; m++) begin
        cos_table[m] = $cos(2.0 * PI * m / 32.0);
        sin_table[m] = $sin(2.0 * PI * m / 32.0);
      end
    endfunction

    // Symbol with cyclic prefix, x[n] = sum_k X[k] exp(+j 2 pi k n / 32)
    function void make_symbol(bit sync, output real re[40], output real im[40]);
      real bin_re [24];
      real bin_im [24];
      real body_re[32];
      real body_im[32];
      for (int b = 0; b < 24; b++) begin
        if (sync) begin
          bin_re[b] = SYNC_RE[b];
          bin_im[b] = SYNC_IM[b];
        end else begin
          bin_re[b] = ($urandom_range(1) == 1 ? 1.0 : -1.0) / $sqrt(2.0);
          bin_im[b] = ($urandom_range(1) == 1 ? 1.0 : -1.0) / $sqrt(2.0);
        end
      end
      for (int n = 0; n < 32; n++) begin
        body_re[n] = 0.0;
        body_im[n] = 0.0;
        for (int b = 0; b < 24; b++) begin
          int k;
          int m;
          k = (b < 12) ? b - 12 : b - 11;
          m = ((k * n) % 32 + 32) % 32;
          body_re[n] += bin_re[b] * cos_table[m] - bin_im[b] * sin_table[m];
          body_im[n] += bin_re[b] * sin_table[m] + bin_im[b] * cos_table[m];
        end
      end
      for (int n = 0; n < 40; n++) begin
        re[n] = body_re[(n+24)%32];
        im[n] = body_im[(n+24)%32];
      end
    endfunction

    // A sidelobe that outranks the path. The 13 samples that the sidelobe's other half reads take
    // a negated copy of the samples its shared half reads, and the path's own half on that side
    // is faded to 0.75, so the sidelobe's lag metric is 2 |C|^2 against the path's 1.125 |C|^2
    // and its cross term lies half a turn from the path's. The late one writes data symbol 0,
    // the early one the end of the guard symbol and the start of the sync prefix.
    function void plant_sidelobe(int side, ref real tx_re[TX_LEN], ref real tx_im[TX_LEN]);
      int copy_to;
      int copy_from;
      int faded;
      copy_from = side > 0 ? SYNC_BODY_START + 16 : SYNC_BODY_START;
      copy_to = side > 0 ? SYNC_BODY_START + 32 : SYNC_BODY_START - 16;
      faded = side > 0 ? SYNC_BODY_START : SYNC_BODY_START + 16;
      for (int n = 0; n < 13; n++) begin
        tx_re[copy_to+n] = -tx_re[copy_from+n];
        tx_im[copy_to+n] = -tx_im[copy_from+n];
        tx_re[faded+n] *= SIDELOBE_FADE;
        tx_im[faded+n] *= SIDELOBE_FADE;
      end
    endfunction

    // The window is silent except for three copies of the reference, scaled and turned by one
    // random value per antenna, at window samples 16 + lag, 32 + lag and 48 + lag. Lag L reads
    // its halves at 16 + L and 32 + L, so the lags lag - 3 to lag + 3 and the lags 16 later read
    // the same samples bit for bit (the copies with the silent gaps and edges around them). Their
    // lag metrics and cross terms are then equal, and the four windows around the path tie exactly
    // on S with the four windows 16 lags later. The earliest window gives the timing lag + 1.
    function void build_repeated_body(acq_case c);
      for (int a = 0; a < c.num_antennas; a++) begin
        real turn;
        real scale;
        logic [23:0] copy[REFERENCE_TAPS];
        turn  = uniform(0.0, 2.0 * PI);
        scale = c.body_scale * uniform(0.7, 1.0);
        for (int n = 0; n < REFERENCE_TAPS; n++) begin
          int re;
          int im;
          re = quantize(scale * ($cos(turn) * REFERENCE_RE[n] - $sin(turn) * REFERENCE_IM[n]));
          im = quantize(scale * ($sin(turn) * REFERENCE_RE[n] + $cos(turn) * REFERENCE_IM[n]));
          copy[n] = {12'(im), 12'(re)};
        end
        for (int i = 0; i < WINDOW; i++) c.window[a][i] = '0;
        for (int copy_index = 0; copy_index < 3; copy_index++) begin
          for (int n = 0; n < REFERENCE_TAPS; n++) begin
            c.window[a][16+c.lag+16*copy_index+n] = copy[n];
          end
        end
      end
    endfunction

    // Fill the window of every antenna; window sample i sits at slot position 32 + i
    function void build(acq_case c);
      real tx_re[TX_LEN];
      real tx_im[TX_LEN];
      real sym_re[40];
      real sym_im[40];
      real scale;
      real noise_sd;
      real raw;
      if (c.repeated_body) begin
        build_repeated_body(c);
        return;
      end
      // The engine applies the gain, so the tile holds the level before it
      raw = 256.0 / real'(c.gain);
      scale = raw * c.amplitude / $sqrt(24.0);
      noise_sd = c.noiseless ? 0.0 : raw * c.amplitude * $sqrt(0.5 * $pow(10.0, -c.snr_db / 10.0));
      for (int a = 0; a < c.num_antennas; a++) begin
        real phase;
        real second_phase;
        int  delay;
        // Nothing is sent in the guard symbol (s = 1), as at the top level, because the lags
        // 16 samples before a path read it
        for (int s = 0; s < 5; s++) begin
          make_symbol(s == 2 && !c.noise_only, sym_re, sym_im);
          for (int n = 0; n < 40; n++) begin
            tx_re[40*s+n] = (c.noise_only || s == 1) ? 0.0 : sym_re[n] * scale;
            tx_im[40*s+n] = (c.noise_only || s == 1) ? 0.0 : sym_im[n] * scale;
          end
        end
        if (c.sidelobe != 0) plant_sidelobe(c.sidelobe, tx_re, tx_im);
        phase = uniform(0.0, 2.0 * PI);
        second_phase = uniform(0.0, 2.0 * PI);
        delay = (a == 1) ? c.antenna_skew : 0;
        for (int i = 0; i < WINDOW; i++) begin
          int  t;
          real y_re;
          real y_im;
          real rot;
          real out_re;
          real out_im;
          t = 32 + i + 40 - c.lag - delay;
          y_re = tx_re[t];
          y_im = tx_im[t];
          if (c.two_path) begin
            y_re += c.path_gain * ($cos(
                second_phase
            ) * tx_re[t-c.path_delay] - $sin(
                second_phase
            ) * tx_im[t-c.path_delay]);
            y_im += c.path_gain * ($sin(
                second_phase
            ) * tx_re[t-c.path_delay] + $cos(
                second_phase
            ) * tx_im[t-c.path_delay]);
          end
          rot = phase + 2.0 * PI * c.cfo_hz * real'(c.win_start + i) / SAMPLE_RATE;
          out_re = $cos(rot) * y_re - $sin(rot) * y_im + noise_sd * gaussian();
          out_im = $sin(rot) * y_re + $cos(rot) * y_im + noise_sd * gaussian();
          c.window[a][i] = {12'(quantize(out_im)), 12'(quantize(out_re))};
        end
      end
    endfunction
  endclass

endpackage
