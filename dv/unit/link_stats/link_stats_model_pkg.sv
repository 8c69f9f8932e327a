// Transaction-level model of the link statistics and interrupt causes
package link_stats_model_pkg;
  import blx_pkg::*;
  import blx_regs_pkg::NUM_IRQ_CAUSES;

  localparam int EVM_LATENCY = 3;

  class link_stats_model;
    int num_links;
    bit [15:0] hits[MAX_LINKS];
    bit [15:0] misses[MAX_LINKS];
    bit [15:0] dropped[MAX_LINKS];
    bit [15:0] late[MAX_LINKS];
    bit [15:0] snr[MAX_LINKS];
    bit [15:0] erased_bins[MAX_LINKS];
    bit [15:0] bursts[MAX_LINKS];
    bit [19:0] evm_state[MAX_LINKS];
    bit [NUM_IRQ_CAUSES-1:0] irq_status[MAX_LINKS];
    bit [NUM_IRQ_CAUSES-1:0] irq_enable[MAX_LINKS];

    // Errors on their way through the filter pipeline, oldest first
    int evm_link_queue[$];
    bit [15:0] evm_err_queue[$];
    int evm_age_queue[$];

    function new(int num_links);
      this.num_links = num_links;
      reset();
    endfunction

    function void reset();
      for (int link = 0; link < MAX_LINKS; link++) begin
        hits[link] = 0;
        misses[link] = 0;
        dropped[link] = 0;
        late[link] = 0;
        snr[link] = 0;
        erased_bins[link] = 0;
        bursts[link] = 0;
        evm_state[link] = 0;
        irq_status[link] = 0;
        irq_enable[link] = 0;
      end
      evm_link_queue.delete();
      evm_err_queue.delete();
      evm_age_queue.delete();
    endfunction

    static function bit [15:0] saturating_increment(bit [15:0] value);
      return (value == 16'hFFFF) ? value : value + 16'd1;
    endfunction

    // A start clears the link's statistics and errors still in the filter pipeline.
    function void clear(int link);
      hits[link] = 0;
      misses[link] = 0;
      dropped[link] = 0;
      late[link] = 0;
      snr[link] = 0;
      erased_bins[link] = 0;
      bursts[link] = 0;
      evm_state[link] = 0;
      for (int i = evm_link_queue.size() - 1; i >= 0; i--) begin
        if (evm_link_queue[i] == link) begin
          evm_link_queue.delete(i);
          evm_err_queue.delete(i);
          evm_age_queue.delete(i);
        end
      end
    endfunction

    function void search_result(int link, bit hit);
      if (hit) hits[link] = saturating_increment(hits[link]);
      else misses[link] = saturating_increment(misses[link]);
    endfunction

    function void symbol_dropped(int link);
      dropped[link] = saturating_increment(dropped[link]);
    endfunction

    function void retune_late(int link);
      late[link] = saturating_increment(late[link]);
    endfunction

    // One job's erasure report: the bin test's count, or a burst symbol
    function void erase_report(int link, int bin_count, bit burst);
      int sum;
      sum = int'(erased_bins[link]) + bin_count;
      erased_bins[link] = (sum > 16'hFFFF) ? 16'hFFFF : 16'(sum);
      if (burst) bursts[link] = saturating_increment(bursts[link]);
    endfunction

    function void pilot_snr(int link, bit [15:0] value);
      snr[link] = value;
    endfunction

    function void decision_error(int link, bit [15:0] err);
      evm_link_queue.push_back(link);
      evm_err_queue.push_back(err);
      evm_age_queue.push_back(0);
    endfunction

    // One clock edge of the filter pipeline
    function void evm_edge();
      for (int i = 0; i < evm_age_queue.size(); i++) evm_age_queue[i]++;
      while (evm_age_queue.size() > 0 && evm_age_queue[0] >= EVM_LATENCY) begin
        int link;
        int state;
        int diff;
        link = evm_link_queue.pop_front();
        diff = 16 * int'(evm_err_queue.pop_front()) - int'(evm_state[link]);
        void'(evm_age_queue.pop_front());
        state = int'(evm_state[link]) + (diff >>> 4);
        evm_state[link] = 20'(state);
      end
    endfunction

    function bit [15:0] evm(int link);
      return evm_state[link][19:4];
    endfunction

    // Acknowledge and set of one cycle: a cause that sets in the acknowledge cycle stays set.
    function void irq_cycle(int link, bit [NUM_IRQ_CAUSES-1:0] set,
                            bit [NUM_IRQ_CAUSES-1:0] ack);
      irq_status[link] = (irq_status[link] & ~ack) | set;
    endfunction

    function bit pending(int link);
      return |(irq_status[link] & irq_enable[link]);
    endfunction

    function bit [MAX_LINKS-1:0] pending_vector();
      bit [MAX_LINKS-1:0] vector;
      vector = '0;
      for (int link = 0; link < num_links; link++) vector[link] = pending(link);
      return vector;
    endfunction

    static function bit [NUM_IRQ_CAUSES-1:0] causes_of(blx_link_events_t events,
                                                       bit dropped_pulse, bit burst_pulse = 1'b0,
                                                       bit refused_pulse = 1'b0);
      return {
        refused_pulse,
        burst_pulse,
        events.skew_error,
        events.retune_late,
        dropped_pulse,
        events.went_cold,
        events.search_miss
      };
    endfunction
  endclass

endpackage
