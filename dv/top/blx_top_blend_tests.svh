// Share of symbols whose pilots smoothing blends, at three SNRs, as the reference model decides it
class blx_blend_test extends blx_load_test;
  localparam int NUM_LEVELS = 3;
  localparam int LEVEL_DB[NUM_LEVELS] = '{8, 15, 30};
  localparam int SMOOTH_SHIFT = 2;
  localparam int SYMBOLS_MIN = 200;

  function new(blx_env env);
    super.new(env);
  endfunction

  static task run_in(blx_env env, inout int errors);
    blx_blend_test test;
    test = new(env);
    test.test_blend();
    errors += test.errors;
  endtask

  // Every stream of the link at one SNR, drawn again so that the noise level follows it
  function void set_snr(int link, int snr_db);
    for (int antenna = 0; antenna < cfg.num_antennas; antenna++) begin
      blx_channel channel;
      channel = env.samples.channels[tx(link).stream(antenna)];
      channel.snr_tenths_min = snr_db * 10;
      channel.snr_tenths_max = snr_db * 10;
      channel.draw();
    end
  endfunction

  // Links take the levels in turn, all in QPSK with smoothing on
  task test_blend();
    int symbols  [NUM_LEVELS];
    int blended  [NUM_LEVELS];
    int compared [NUM_LEVELS];
    int differing[NUM_LEVELS];

    if (cfg.run_links.size() < NUM_LEVELS) begin
      fail($sformatf(
           "the test needs at least %0d links, LINKS=%0d", NUM_LEVELS, cfg.run_links.size()));
      return;
    end
    foreach (cfg.run_links[i]) set_snr(cfg.run_links[i], LEVEL_DB[i%NUM_LEVELS]);
    bring_up();
    if (env.reference == null) begin
      fail("the test needs the reference model, +BITEXACT=0 is not allowed");
      return;
    end
    if (!cfg.eq_tap) begin
      fail("the test needs the equalizer tap, +EQ_TAP=0 is not allowed");
      return;
    end
    foreach (cfg.run_links[i]) begin
      blx_link_cfg_t settings;
      int link;
      link = cfg.run_links[i];
      settings = tx(link).cfg_shadow;
      settings.mod16 = 1'b0;
      settings.smooth_en = 1'b1;
      settings.smooth_shift = 3'(SMOOTH_SHIFT);
      write_shadow(link, settings);
      start_link(link, cfg.hops);
    end
    env.drain(4000);

    // Tally by level before the report closes the sessions
    foreach (cfg.run_links[i]) begin
      int link;
      int level;
      link  = cfg.run_links[i];
      level = i % NUM_LEVELS;
      symbols[level] += env.reference.smooth_symbols[link];
      blended[level] += env.reference.blended_symbols[link];
      compared[level] += env.scoreboard.score[link].eq_symbols;
      differing[level] += env.scoreboard.score[link].eq_mismatches;
      $display(
          "[test] link %0d at %0d dB: %0d of %0d symbols blended, %0d equalized symbols compared",
          link, LEVEL_DB[level], env.reference.blended_symbols[link],
          env.reference.smooth_symbols[link], env.scoreboard.score[link].eq_symbols);
    end

    for (int level = 0; level < NUM_LEVELS; level++) begin
      real fraction;
      fraction = (symbols[level] > 0) ? real'(blended[level]) / real'(symbols[level]) : 0.0;
      $display(
          "[test] blend fraction at %0d dB: %0.3f (%0d of %0d symbols), %0d compared, %0d differ",
          LEVEL_DB[level], fraction, blended[level], symbols[level], compared[level],
          differing[level]);
      if (symbols[level] < SYMBOLS_MIN)
        fail($sformatf(
             "%0d dB: the model processed %0d symbols with smoothing, fewer than %0d",
             LEVEL_DB[level],
             symbols[level],
             SYMBOLS_MIN
             ));
      if (compared[level] != symbols[level])
        fail($sformatf(
             "%0d dB: %0d equalized symbols compared against %0d in the model",
             LEVEL_DB[level],
             compared[level],
             symbols[level]
             ));
      if (differing[level] != 0)
        fail(
            $sformatf(
            "%0d dB: %0d equalized symbols differ from the model", LEVEL_DB[level], differing[level]
            ));
    end
  endtask
endclass
