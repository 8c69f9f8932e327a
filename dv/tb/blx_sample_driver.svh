// Receive channel of one stream: link signal, noise and 12-bit quantization
class blx_channel;
  int stream;
  int antenna;
  blx_link_tx link;
  bit [31:0] key;
  real rms;
  real sigma;
  bit noise_when_idle;

  // SNR of the stream in tenths of a dB
  rand int snr_tenths;
  int snr_tenths_min;
  int snr_tenths_max;
  constraint c_snr {snr_tenths inside {[snr_tenths_min : snr_tenths_max]};}

  function new(int stream, int antenna, blx_link_tx link, blx_tb_cfg cfg);
    this.stream = stream;
    this.antenna = antenna;
    this.link = link;
    key = blx_noise::mix(32'h51a7_0000 + 32'(stream));
    snr_tenths_min = int'(cfg.snr_db_min * 10.0);
    snr_tenths_max = int'(cfg.snr_db * 10.0);
    rms = cfg.rms;
    noise_when_idle = cfg.idle_streams_noise;
  endfunction

  // A randomize() called from the constructor leaves the fields at zero in Verilator 5.052, so
  // the owner draws the SNR once the object exists
  function void draw();
    srandom(key);
    if (!randomize()) $fatal(1, "stream %0d: no SNR", stream);
    sigma = rms / $sqrt(2.0 * $pow(10.0, real'(snr_tenths) / 100.0));
  endfunction

  static function bit [SAMPLE_W-1:0] quantize(real value);
    int level;
    level = (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (level > 2047) level = 2047;
    if (level < -2048) level = -2048;
    return SAMPLE_W'(level);
  endfunction

  function bit [31:0] word(bit [COUNT_W-1:0] count);
    real re;
    real im;
    real noise_re;
    real noise_im;
    real extra_re;
    real extra_im;
    link.signal(antenna, count, re, im);
    link.interference(antenna, count, sigma, extra_re, extra_im);
    re += extra_re;
    im += extra_im;
    if (link.running || noise_when_idle) begin
      blx_noise::gaussian(key ^ 32'(link.session << 20), count, noise_re, noise_im);
      re += sigma * noise_re;
      im += sigma * noise_im;
    end
    return {4'd0, quantize(im), 4'd0, quantize(re)};
  endfunction
endclass

// Rate and starting phase of one link's streams
class blx_stream_pacing;
  rand int period;
  rand int phase_pct;
  int period_min;
  int period_max;
  constraint c_period {period inside {[period_min : period_max]};}
  constraint c_phase {phase_pct inside {[0 : 99]};}
endclass

typedef struct {
  longint cycle;
  int stream;
  logic [IQ_W-1:0] iq;
} blx_model_sample_t;

// Interleaves the streams on the sample input and keeps every stream's accepted count
class blx_sample_driver;
  virtual blx_sample_if vif;
  blx_tb_cfg cfg;
  blx_channel channels[NUM_STREAMS];
  blx_ref_rx reference;

  // Pacing, a token bucket per stream
  bit active[NUM_STREAMS];
  int period[NUM_STREAMS];
  // Samples per cycle of a stream fed faster than a whole period allows, 0 when unused
  real rate[NUM_STREAMS];
  real tokens[NUM_STREAMS];
  real capacity;
  int rotate;
  blx_stream_pacing pacing;
  blx_ready_pattern offers;

  // The model takes each accepted sample this many cycles late. A settings write reaches the
  // link's hop from the apply sample accepted 4 cycles before its write cycle, so handing the
  // write to the model in its write cycle keeps both in the block's order.
  localparam int MODEL_DELAY = 5;
  blx_model_sample_t model_queue[$];

  // Streams that a test holds in front of a count until it resumes them
  bit [COUNT_W-1:0] pause_count[int];

  // Accepted samples
  bit [COUNT_W-1:0] count[NUM_STREAMS];
  longint accept_cycle[NUM_STREAMS][bit [COUNT_W-1:0]];
  longint accepted_total;

  // Beat on the port
  bit beat_valid;
  int beat_stream;
  bit [31:0] beat_word;

  function new(virtual blx_sample_if vif, blx_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    capacity = (cfg.burst > 1) ? real'(cfg.burst) : 1.0;
    pacing = new();
    pacing.period_min = cfg.period_min;
    pacing.period_max = cfg.period_max;
    offers = new(100 - cfg.gap_pct);
    // Both antennas of a link run at one rate, so they stay within the skew limit
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (s % cfg.num_antennas == 0) begin
        if (!pacing.randomize()) $fatal(1, "stream %0d: no pacing", s);
        period[s] = pacing.period;
        tokens[s] = real'(pacing.phase_pct) / 100.0;
      end else begin
        period[s] = period[s-1];
        tokens[s] = tokens[s-1];
      end
      if (cfg.align_streams) tokens[s] = 0.0;
      if (s % cfg.num_antennas == 1) tokens[s] -= real'(cfg.lag_b);
      active[s] = cfg.idle_streams_noise;
    end
  endfunction

  // Delay a stream by a number of its sample periods, or change its rate
  function void hold(int stream, int samples);
    tokens[stream] -= real'(samples);
  endfunction

  function void set_period(int stream, int cycles);
    period[stream] = cycles;
    rate[stream] = 0.0;
  endfunction

  function void set_rate(int stream, real samples_per_cycle);
    rate[stream] = samples_per_cycle;
  endfunction

  function void pause(int stream, bit [COUNT_W-1:0] at_count);
    pause_count[stream] = at_count;
  endfunction

  function void resume(int stream);
    pause_count.delete(stream);
  endfunction

  function void reset();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      count[s] = '0;
      accept_cycle[s].delete();
    end
    beat_valid = 0;
    pause_count.delete();
    model_queue.delete();
    vif.tvalid <= 1'b0;
  endfunction

  // Samples of a stream that the model has taken so far
  function bit [COUNT_W-1:0] model_count(int stream);
    bit [COUNT_W-1:0] behind;
    behind = '0;
    foreach (model_queue[i]) if (model_queue[i].stream == stream) behind++;
    return count[stream] - behind;
  endfunction

  function longint cycle_of(int stream, bit [COUNT_W-1:0] sample_count);
    if (!accept_cycle[stream].exists(sample_count)) return -1;
    return accept_cycle[stream][sample_count];
  endfunction

  function void observe(longint cycle);
    if (vif.tvalid === 1'b1 && vif.tready === 1'b1) accept(cycle);
    while (model_queue.size() > 0 && model_queue[0].cycle + MODEL_DELAY <= cycle) begin
      blx_model_sample_t item;
      item = model_queue.pop_front();
      if (reference != null) reference.push_sample(item.stream, item.iq);
    end
  endfunction

  function void accept(longint cycle);
    accept_cycle[beat_stream][count[beat_stream]] = cycle;
    if (reference != null)
      model_queue.push_back('{cycle, beat_stream, {vif.tdata[27:16], vif.tdata[11:0]}});
    if (accept_cycle[beat_stream].exists(count[beat_stream] - 32'd16384))
      accept_cycle[beat_stream].delete(count[beat_stream] - 32'd16384);
    count[beat_stream]++;
    accepted_total++;
    beat_valid = 0;
  endfunction

  function bit wants(int stream);
    blx_channel channel;
    channel = channels[stream];
    if (pause_count.exists(stream) && count[stream] == pause_count[stream]) return 0;
    if (channel.link.running) return channel.link.sending(channel.antenna, count[stream]);
    return active[stream];
  endfunction

  function void drive(longint cycle);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      tokens[s] += (rate[s] > 0.0) ? rate[s] : 1.0 / real'(period[s]);
      if (tokens[s] > capacity) tokens[s] = capacity;
    end
    if (!beat_valid && offers.next()) begin
      for (int i = 0; i < NUM_STREAMS; i++) begin
        int s;
        s = (rotate + i) % NUM_STREAMS;
        if (tokens[s] >= 1.0 && wants(s)) begin
          blx_channel channel;
          channel = channels[s];
          channel.link.prepare(count[s] - channel.link.delta[channel.antenna], cycle);
          beat_word   = channel.word(count[s]);
          beat_stream = s;
          beat_valid  = 1;
          tokens[s] -= 1.0;
          rotate = s + 1;
          break;
        end
      end
    end
    vif.tvalid <= beat_valid;
    vif.tdata  <= beat_word;
    vif.tdest  <= STREAM_W'(beat_stream);
  endfunction
endclass
