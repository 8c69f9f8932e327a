// RF front end on the retune stream
class blx_rf_model;
  virtual blx_retune_if vif;
  blx_tb_cfg cfg;
  blx_link_tx links[MAX_LINKS];
  blx_sample_driver samples;
  int single_link;

  // Own hop generator and hop set per link
  blx_hop_gen gen[MAX_LINKS];
  blx_hop_set_state hop_set[MAX_LINKS];
  bit [HOP_W-1:0] first_hop[MAX_LINKS];
  int own_freq[MAX_LINKS][$];

  int next_index[MAX_LINKS];
  int shown_index;
  bit shown_valid;
  bit [31:0] shown_data;
  bit ready;
  bit hold_ready;
  blx_ready_pattern ready_pattern;

  // A hop whose request is held off, for the late-retune test
  int hold_link;
  int hold_index;
  int hold_samples;

  blx_coverage coverage;
  int requests;
  int late_count[MAX_LINKS];
  int replaced;
  int errors;

  function new(virtual blx_retune_if vif, blx_tb_cfg cfg, blx_sample_driver samples);
    this.vif = vif;
    this.cfg = cfg;
    this.samples = samples;
    hold_link = -1;
    ready_pattern = new(cfg.rf_ready_pct);
    for (int l = 0; l < MAX_LINKS; l++) begin
      gen[l] = new();
    end

    // Made with the random state put back, so that later objects draw as before the hop sets
    begin
      std::process caller;
      string state;
      caller = process::self();
      state = caller.get_randstate();
      for (int l = 0; l < MAX_LINKS; l++) hop_set[l] = new();
      caller.set_randstate(state);
    end
  endfunction

  // A test may hold TREADY high, in reset too
  function void reset();
    shown_valid = 0;
    ready = hold_ready;
    vif.tready <= hold_ready;
  endfunction

  function void session_started(int link, bit [SEED_W-1:0] seed, bit [HOP_W-1:0] hop = '0,
                               bit [NUM_FREQS-1:0] start_set = '1);
    hop_set[link].start(start_set, hop);
    first_hop[link] = hop;
    gen[link].load(seed);
    own_freq[link].delete();
    next_index[link] = 0;
    late_count[link] = 0;
  endfunction

  // A change of set agreed with the body pack, taken at the hop numbered instant
  function void agree_set(int link, bit [NUM_FREQS-1:0] set, bit [HOP_W-1:0] instant);
    hop_set[link].agree(set, instant);
  endfunction

  function int expected_freq(int link, int index);
    while (own_freq[link].size() <= index) begin
      bit [HOP_W-1:0] hop;
      hop = first_hop[link] + HOP_W'(own_freq[link].size());
      gen[link].step();
      own_freq[link].push_back(gen[link].set_freq(hop_set[link].enter(hop)));
    end
    return own_freq[link][index];
  endfunction

  function void fail(string text);
    errors++;
    $error("retune: %s", text);
  endfunction

  // A request appears on the port, or a pending one is replaced
  function int check_request(bit [31:0] data, longint cycle);
    blx_retune_t request;
    blx_link_tx link;
    blx_tx_hop hop;
    int index;
    longint apply_cycle;
    request = data;
    if (int'(request.link) != int'(data[4:0]) || int'(request.freq) != int'(data[10:5]) ||
        int'(request.hop) != int'(data[26:11]))
      fail($sformatf("request %h does not follow the interface's field layout", data));
    if (int'(request.link) >= cfg.num_links || !links[request.link].running) begin
      fail($sformatf("request for link %0d, which is not running", request.link));
      return -1;
    end
    link  = links[request.link];
    index = next_index[request.link];
    while (index + 1 < link.hops.size() && link.hops[index].slot.hop != request.hop) begin
      replaced++;
      index++;
    end
    if (index >= link.hops.size()) begin
      fail($sformatf("link %0d asks for hop %0d before its apply point", request.link, request.hop
           ));
      return -1;
    end
    hop = link.hops[index];
    if (link.stopped && index > link.stop_hop_index)
      fail($sformatf(
           "link %0d: request for hop %0d after the link stopped", request.link, request.hop));
    if (hop.slot.hop != request.hop)
      fail($sformatf(
           "link %0d: hop counter %0d, expected %0d", request.link, request.hop, hop.slot.hop));
    if (int'(request.freq) != expected_freq(
            request.link, index
        ) || int'(request.freq) != hop.slot.freq)
      fail($sformatf(
           "link %0d hop %0d: frequency %0d, expected %0d",
           request.link,
           request.hop,
           request.freq,
           expected_freq(
               request.link, index
           )
           ));

    // Issue point against the apply sample, the later antenna's in the diversity build
    if (hop.pending_count >= 0 && !hop.request_seen) begin
      apply_cycle = samples.cycle_of(link.stream(0), COUNT_W'(hop.pending_count));
      for (int antenna = 1; antenna < link.num_antennas && apply_cycle >= 0; antenna++) begin
        longint later;
        later = samples.cycle_of(link.stream(antenna),
                                 COUNT_W'(hop.pending_count) + link.start_delta[antenna]);
        if (later < 0 || later > apply_cycle) apply_cycle = later;
      end
      if (apply_cycle < 0 || cycle <= apply_cycle)
        fail($sformatf(
             "link %0d hop %0d: request shown before the apply sample (count %0d)",
             request.link,
             request.hop,
             hop.pending_count
             ));
      else if (single_link && cfg.retune_issue_max > 0 && cycle - apply_cycle > cfg.retune_issue_max)
        fail($sformatf(
             "link %0d hop %0d: request shown %0d cycles after the apply sample",
             request.link,
             request.hop,
             cycle - apply_cycle
             ));
    end
    hop.request_seen  = 1;
    hop.request_cycle = cycle;
    return index;
  endfunction

  function void accept(bit [31:0] data, int index, longint cycle);
    blx_retune_t request;
    blx_link_tx link;
    blx_tx_hop hop;
    longint after;
    request = data;
    link = links[request.link];
    hop = link.hops[index];
    hop.accepted = 1;
    hop.accept_count = longint'(samples.count[link.stream(0)]);
    hop.accept_cycle = cycle;
    link.tuned_freq = request.freq;
    if (hop.pending_count >= 0) begin
      after = hop.accept_count - (hop.pending_count + 1);
      if (after >= RETUNE_LATE_SAMPLES) begin
        hop.late = 1;
        late_count[request.link]++;
        $display("[rf] link %0d hop %0d accepted late, %0d samples after its apply sample",
                 request.link, request.hop, after);
      end
    end
    next_index[request.link] = index + 1;
    requests++;
    coverage.sample_retune(hop.late, hop.request_cycle == cycle);
  endfunction

  function void observe(longint cycle);
    int index;
    if (vif.tvalid !== 1'b1) begin
      shown_valid = 0;
      return;
    end
    index = shown_index;
    if (!shown_valid || vif.tdata !== shown_data) index = check_request(vif.tdata, cycle);
    if (vif.tready === 1'b1) begin
      if (index >= 0) accept(vif.tdata, index, cycle);
      shown_valid = 0;
    end else begin
      shown_valid = 1;
      shown_data  = vif.tdata;
      shown_index = index;
    end
  endfunction

  function bit holding();
    blx_link_tx link;
    if (hold_link < 0) return 0;
    link = links[hold_link];
    if (!link.running || link.hops.size() <= hold_index) return 0;
    if (link.hops[hold_index].accepted) return 0;
    return longint'(samples.count[link.stream(
        0
    )]) <= link.hops[hold_index].pending_count + hold_samples;
  endfunction

  function void drive();
    ready = hold_ready || (ready_pattern.next() && !holding());
    vif.tready <= ready;
  endfunction
endclass
