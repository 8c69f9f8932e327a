// Minimal transmitter and channel of one link for the reference model's self-test
package blx_ref_tx_pkg;
  import blx_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_RATE = 1.536e6;

  typedef struct {
    real re;
    real im;
  } blx_tx_cplx_t;

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(32'hFFFF_FFFE)) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic blx_tx_cplx_t polar(real magnitude, real angle);
    blx_tx_cplx_t value;
    value.re = magnitude * $cos(angle);
    value.im = magnitude * $sin(angle);
    return value;
  endfunction

  // One hop as it was sent
  class blx_tx_hop;
    int index;
    int hop;
    int freq;
    int offset;
    int slot_base;
    bit mod16;
    real cfo_hz;
    int path_delay;
    blx_tx_cplx_t path_gain[MAX_ANTENNAS][2];
    bit bits[NUM_DATA_SYMBOLS][];
    blx_tx_cplx_t points[NUM_DATA_SYMBOLS][NUM_DATA_BINS];

    // Timing of the acquisition section for a channel whose first path is its only strong lag
    function int timing();
      return (offset < MAX_OFFSET) ? offset + 1 : MAX_OFFSET;
    endfunction
  endclass

  class blx_ref_tx;
    localparam int DATA_BIN[NUM_DATA_BINS] = '{
        -12,
        -10,
        -9,
        -8,
        -7,
        -6,
        -5,
        -3,
        -2,
        -1,
        1,
        2,
        3,
        5,
        6,
        7,
        8,
        9,
        10,
        12
    };
    localparam int PILOT_BIN[NUM_PILOTS] = '{-11, -4, 4, 11};
    localparam int PILOT_VALUE[NUM_PILOTS] = '{1, 1, 1, -1};
    localparam int SYNC_RE[NUM_USED] = '{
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
    localparam int SYNC_IM[NUM_USED] = '{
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

    int num_antennas = 1;
    int boundary;
    int first_hop;
    bit [31:0] seed;
    int num_hops;
    real rms;
    real snr_db;
    real ppm;
    bit two_path;
    real second_gain;
    int switch_hop;
    blx_tx_hop hops[$];
    blx_tx_cplx_t wave[MAX_ANTENNAS][];
    int samples[MAX_ANTENNAS][];

    // Carrier-relative offset of the oscillator plus a small change per hop
    function real hop_cfo(int freq);
      return ppm * 1.0e-6 * (2402.0 + 2.0 * freq) * 1.0e6 + uniform(-1500.0, 1500.0);
    endfunction

    function void add_symbol(int start, blx_tx_cplx_t spectrum[FFT_LEN], blx_tx_hop hop);
      for (int n = -CP_LEN; n < FFT_LEN; n++) begin
        blx_tx_cplx_t value;
        value.re = 0.0;
        value.im = 0.0;
        for (int k = 0; k < FFT_LEN; k++) begin
          real angle;
          angle = 2.0 * PI * k * n / FFT_LEN;
          value.re += spectrum[k].re * $cos(angle) - spectrum[k].im * $sin(angle);
          value.im += spectrum[k].re * $sin(angle) + spectrum[k].im * $cos(angle);
        end
        value.re *= rms / $sqrt(24.0);
        value.im *= rms / $sqrt(24.0);

        // Paths of the hop's channel, then the frequency offset
        for (int antenna = 0; antenna < num_antennas; antenna++) begin
          for (int path = 0; path < (two_path ? 2 : 1); path++) begin
            int at;
            real turn;
            blx_tx_cplx_t gain;
            blx_tx_cplx_t faded;
            at = start + CP_LEN + n + (path == 1 ? hop.path_delay : 0);
            if (at < 0 || at >= wave[antenna].size()) continue;
            gain = hop.path_gain[antenna][path];
            faded.re = value.re * gain.re - value.im * gain.im;
            faded.im = value.re * gain.im + value.im * gain.re;
            turn = 2.0 * PI * hop.cfo_hz * at / SAMPLE_RATE;
            wave[antenna][at].re += faded.re * $cos(turn) - faded.im * $sin(turn);
            wave[antenna][at].im += faded.re * $sin(turn) + faded.im * $cos(turn);
          end
        end
      end
    endfunction

    function void clear(ref blx_tx_cplx_t spectrum[FFT_LEN]);
      foreach (spectrum[k]) begin
        spectrum[k].re = 0.0;
        spectrum[k].im = 0.0;
      end
    endfunction

    function void generate_samples(int total);
      bit [31:0] state;
      int drift;
      int base;
      int length;
      for (int antenna = 0; antenna < num_antennas; antenna++) begin
        wave[antenna] = new[total];
        samples[antenna] = new[total];
        foreach (wave[antenna][n]) begin
          wave[antenna][n].re = 0.0;
          wave[antenna][n].im = 0.0;
        end
      end

      state  = (seed == 0) ? 32'd1 : seed;
      drift  = 0;
      base   = boundary;
      length = SLOT_LEN;
      for (int h = 0; h < num_hops; h++) begin
        blx_tx_hop hop;
        blx_tx_cplx_t spectrum[FFT_LEN];
        hop = new();
        state = state ^ (state << 13);
        state = state ^ (state >> 17);
        state = state ^ (state << 5);
        hop.index = h;
        hop.hop = (first_hop + h) % (1 << HOP_W);
        hop.freq = int'((longint'(state[31:16]) * NUM_FREQS) >>> 16);
        hop.offset = $urandom_range(2 * MAX_OFFSET) - MAX_OFFSET;
        hop.slot_base = base;
        hop.mod16 = (h >= switch_hop);
        hop.cfo_hz = hop_cfo(hop.freq);
        hop.path_delay = $urandom_range(2, 1);
        for (int antenna = 0; antenna < num_antennas; antenna++) begin
          hop.path_gain[antenna][0] = polar(1.0, uniform(0.0, 2.0 * PI));
          hop.path_gain[antenna][1] = polar(second_gain, uniform(0.0, 2.0 * PI));
        end

        // Sync symbol
        clear(spectrum);
        for (int u = 0; u < NUM_USED; u++) begin
          int bin;
          bin = (u < 12) ? u - 12 : u - 11;
          spectrum[(bin+FFT_LEN)%FFT_LEN].re = SYNC_RE[u];
          spectrum[(bin+FFT_LEN)%FFT_LEN].im = SYNC_IM[u];
        end
        add_symbol(base + 40 + hop.offset, spectrum, hop);

        // Data symbols
        for (int d = 0; d < NUM_DATA_SYMBOLS; d++) begin
          hop.bits[d] = new[hop.mod16 ? 4 * NUM_DATA_BINS : 2 * NUM_DATA_BINS];
          foreach (hop.bits[d][b]) hop.bits[d][b] = 1'($urandom_range(1));
          clear(spectrum);
          for (int p = 0; p < NUM_PILOTS; p++) begin
            spectrum[(PILOT_BIN[p]+FFT_LEN)%FFT_LEN].re = PILOT_VALUE[p];
          end
          for (int j = 0; j < NUM_DATA_BINS; j++) begin
            blx_tx_cplx_t point;
            if (hop.mod16) begin
              point.re = (1.0 - 2.0 * hop.bits[d][4*j]) * (1.0 + 2.0 * hop.bits[d][4*j+1]) /
                  $sqrt(10.0);
              point.im = (1.0 - 2.0 * hop.bits[d][4*j+2]) * (1.0 + 2.0 * hop.bits[d][4*j+3]) /
                  $sqrt(10.0);
            end else begin
              point.re = (1.0 - 2.0 * hop.bits[d][2*j]) / $sqrt(2.0);
              point.im = (1.0 - 2.0 * hop.bits[d][2*j+1]) / $sqrt(2.0);
            end
            hop.points[d][j] = point;
            spectrum[(DATA_BIN[j]+FFT_LEN)%FFT_LEN] = point;
          end
          add_symbol(base + 80 + SYMBOL_LEN * d + hop.offset, spectrum, hop);
        end
        hops.push_back(hop);

        // Next slot, as the receiver's drift filter chooses it after a hit. The search puts the
        // first path at -1, or at 0 when it is at +16, and the filter takes that timing.
        drift = drift + ((16 * hop.timing() - drift) >>> 3);
        base += length;
        if (drift >= 8) begin
          length = SLOT_LEN + 1;
          drift -= 16;
        end else if (drift <= -8) begin
          length = SLOT_LEN - 1;
          drift += 16;
        end else begin
          length = SLOT_LEN;
        end
      end

      // Noise and 12-bit quantization
      for (int antenna = 0; antenna < num_antennas; antenna++) begin
        foreach (wave[antenna][n]) begin
          real sigma;
          sigma = rms / $sqrt(2.0) * (10.0 ** (-snr_db / 20.0));
          samples[antenna][n] = {
            quantize(wave[antenna][n].im + sigma * gaussian()),
            quantize(wave[antenna][n].re + sigma * gaussian())
          };
        end
      end
    endfunction

    // Signed I or Q of a generated {Q, I} word
    function int component(int antenna, int n, bit quadrature);
      int value;
      value = (samples[antenna][n] >> (quadrature ? SAMPLE_W : 0)) & ((1 << SAMPLE_W) - 1);
      return (value >= (1 << (SAMPLE_W - 1))) ? value - (1 << SAMPLE_W) : value;
    endfunction

    function bit [SAMPLE_W-1:0] quantize(real value);
      longint rounded;
      rounded = longint'($floor(value + 0.5));
      if (rounded > 2047) rounded = 2047;
      if (rounded < -2048) rounded = -2048;
      return SAMPLE_W'(rounded);
    endfunction
  endclass
endpackage
