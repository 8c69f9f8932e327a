// Counters of search hits and misses, dropped symbols, late retunes, erased bins and burst symbols
// saturate at 0xFFFF and are cleared when the link is started. The pilot SNR is the link's last
// estimate, and the EVM estimate is a one-pole filter with a pole of 1/16 over the demapper's decision error.
// Each interrupt cause sets a sticky status bit, and irq is the registered OR of status and enable.
// A clear is registered before it reaches the state, so the cycle after it restarts each count
// from that cycle's event and the outputs read zero in it, as if the clear had landed at once.
module blx_link_stats
  import blx_pkg::*;
  import blx_regs_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic clk,
    input logic rst_n,

    // Event sources
    input logic                               pool_result_valid,
    // Only the link and the hit flag of a result are counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_search_result_t                 pool_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input blx_link_events_t   [MAX_LINKS-1:0] hop_stats_events,
    input logic               [MAX_LINKS-1:0] sched_stats_dropped,
    input logic                               demap_stats_lost_valid,
    input logic               [   LINK_W-1:0] demap_stats_lost_link,
    input logic                               est_stats_valid,
    input logic               [   LINK_W-1:0] est_stats_link,
    input logic               [QUALITY_W-1:0] est_stats_snr,
    input logic                               demap_stats_valid,
    input logic               [   LINK_W-1:0] demap_stats_link,
    input logic               [QUALITY_W-1:0] demap_stats_err,

    // Erasure reports of the equalizer
    input logic                    eq_stats_erase_valid,
    input logic [      LINK_W-1:0] eq_stats_erase_link,
    input logic [ERASE_BINS_W-1:0] eq_stats_erase_bins,
    input logic                    eq_stats_erase_burst,
    input logic [   MAX_LINKS-1:0] set_stats_refused,

    // Proposal changes of the quality table
    input logic [MAX_LINKS-1:0] quality_stats_change,

    // From the register file
    input logic            [MAX_LINKS-1:0] regs_stats_clear,
    input blx_irq_causes_t [MAX_LINKS-1:0] regs_stats_irq_ack,
    input blx_irq_causes_t [MAX_LINKS-1:0] regs_stats_irq_enable,

    // To the register file
    output blx_link_stats_t [MAX_LINKS-1:0] stats_regs_info,
    output blx_irq_causes_t [MAX_LINKS-1:0] stats_regs_irq_status,
    output logic            [MAX_LINKS-1:0] stats_regs_irq_pending,
    output logic                            irq
);

  localparam int ERASE_HIGH_W = STAT_COUNT_W - ERASE_BINS_W;

  // EVM filter pipeline
  logic                                           evm_in_valid_q;
  logic        [     LINK_W-1:0]                  evm_in_link_q;
  logic        [  QUALITY_W-1:0]                  evm_in_err_q;
  logic signed [  EVM_STATE_W:0]                  evm_diff_q;
  logic        [  MAX_LINKS-1:0][EVM_STATE_W-1:0] evm_state;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  MAX_LINKS-1:0]                  evm_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [EVM_STATE_W-1:0]                  evm_state_sel;
  logic signed [  EVM_STATE_W:0]                  evm_diff_next;
  logic signed [  EVM_STATE_W:0]                  evm_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_in_valid_q <= 1'b0;
    end else begin
      evm_in_valid_q <= demap_stats_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_in_link_q <= '0;
      evm_in_err_q  <= '0;
    end else if (demap_stats_valid) begin
      evm_in_link_q <= demap_stats_link;
      evm_in_err_q  <= demap_stats_err;
    end
  end

  assign evm_state_sel = evm_state[evm_in_link_q];
  assign evm_diff_next = $signed(
      {1'b0, evm_in_err_q, {EVM_FRAC{1'b0}}}
  ) - $signed(
      {1'b0, evm_state_sel}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_diff_q <= '0;
    end else if (evm_in_valid_q) begin
      evm_diff_q <= evm_diff_next;
    end
  end

  assign evm_step = evm_diff_q >>> EVM_SHIFT;

  // Per-link state
  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      logic                               clear_q;
      logic                               hit_event;
      logic                               miss_event;
      logic            [STAT_COUNT_W-1:0] hits_q;
      logic            [STAT_COUNT_W-1:0] misses_q;
      logic                               lost_event;
      logic            [STAT_COUNT_W-1:0] dropped_base;
      logic            [  STAT_COUNT_W:0] dropped_sum;
      logic            [STAT_COUNT_W-1:0] dropped_q;
      logic            [STAT_COUNT_W-1:0] late_q;
      logic                               erase_event;
      logic                               burst_event;
      logic            [ERASE_BINS_W-1:0] erase_bins;
      logic            [  ERASE_BINS_W:0] erased_low_sum;
      logic            [ERASE_HIGH_W-1:0] erased_high;
      logic            [ERASE_HIGH_W-1:0] erased_high_next;
      logic            [STAT_COUNT_W-1:0] erased_next;
      logic            [STAT_COUNT_W-1:0] erased_q;
      logic            [STAT_COUNT_W-1:0] bursts_q;
      logic            [   QUALITY_W-1:0] snr_q;
      logic                               evm_hit_q;
      logic            [ EVM_STATE_W-1:0] evm_q;
      blx_irq_causes_t                    cause_set;
      blx_irq_causes_t                    status_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clear_q <= 1'b0;
        end else begin
          clear_q <= regs_stats_clear[link];
        end
      end

      assign hit_event = pool_result_valid & (pool_result.link == LINK_W'(link)) & pool_result.hit;
      assign miss_event = pool_result_valid & (pool_result.link == LINK_W'(link)) & ~pool_result.hit;

      // Counters
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hits_q <= '0;
        end else if (clear_q) begin
          hits_q <= STAT_COUNT_W'(hit_event);
        end else if (hit_event && (hits_q != '1)) begin
          hits_q <= hits_q + 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          misses_q <= '0;
        end else if (clear_q) begin
          misses_q <= STAT_COUNT_W'(miss_event);
        end else if (miss_event && (misses_q != '1)) begin
          misses_q <= misses_q + 1'b1;
        end
      end

      // Dropped symbols: a scheduler drop and a symbol that the FFT feed lost. A link's own drop
      // and lost symbol never share a cycle, because its next head waits for the lost symbol's
      // completion (scheduler section); the sum takes both inputs all the same.
      assign lost_event = demap_stats_lost_valid && (demap_stats_lost_link == LINK_W'(link));
      assign dropped_base = clear_q ? '0 : dropped_q;
      assign dropped_sum = (STAT_COUNT_W + 1)'(dropped_base) +
          (STAT_COUNT_W + 1)'(sched_stats_dropped[link]) + (STAT_COUNT_W + 1)'(lost_event);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dropped_q <= '0;
        end else if (clear_q || sched_stats_dropped[link] || lost_event) begin
          dropped_q <= dropped_sum[STAT_COUNT_W] ? '1 : dropped_sum[STAT_COUNT_W-1:0];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_q <= '0;
        end else if (clear_q) begin
          late_q <= STAT_COUNT_W'(hop_stats_events[link].retune_late);
        end else if (hop_stats_events[link].retune_late && (late_q != '1)) begin
          late_q <= late_q + 1'b1;
        end
      end

      // Erasure counters
      assign erase_event = eq_stats_erase_valid & (eq_stats_erase_link == LINK_W'(link));
      assign burst_event = erase_event & eq_stats_erase_burst;
      assign erase_bins = erase_event ? eq_stats_erase_bins : '0;

      // The bins enter a narrow sum of the low bits, whose carry picks the high bits or their
      // increment, so that the path from the report stays short
      assign erased_low_sum = {1'b0, erased_q[ERASE_BINS_W-1:0]} + {1'b0, eq_stats_erase_bins};
      assign erased_high = erased_q[STAT_COUNT_W-1:ERASE_BINS_W];
      assign erased_high_next = erased_high + 1'b1;

      always_comb begin
        if (!erased_low_sum[ERASE_BINS_W]) begin
          erased_next = {erased_high, erased_low_sum[ERASE_BINS_W-1:0]};
        end else if (erased_high == '1) begin
          erased_next = '1;
        end else begin
          erased_next = {erased_high_next, erased_low_sum[ERASE_BINS_W-1:0]};
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          erased_q <= '0;
        end else if (clear_q) begin
          erased_q <= STAT_COUNT_W'(erase_bins);
        end else if (erase_event) begin
          erased_q <= erased_next;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bursts_q <= '0;
        end else if (clear_q) begin
          bursts_q <= STAT_COUNT_W'(burst_event);
        end else if (burst_event && (bursts_q != '1)) begin
          bursts_q <= bursts_q + 1'b1;
        end
      end

      // Pilot SNR
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          snr_q <= '0;
        end else if (est_stats_valid && (est_stats_link == LINK_W'(link))) begin
          snr_q <= est_stats_snr;
        end else if (clear_q) begin
          snr_q <= '0;
        end
      end

      // EVM filter state. The link's own hit flag is decoded beside the difference, so the
      // filter's enable leaves a register instead of a compare of the link number.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          evm_hit_q <= 1'b0;
        end else begin
          evm_hit_q <= evm_in_valid_q && (evm_in_link_q == LINK_W'(link)) && !clear_q;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          evm_q <= '0;
        end else if (clear_q) begin
          evm_q <= '0;
        end else if (evm_hit_q) begin
          evm_q <= EVM_STATE_W'($signed({1'b0, evm_q}) + evm_step);
        end
      end

      assign evm_state[link]                     = evm_q;
      assign evm_hit[link]                       = evm_hit_q;

      // Zero in the cycle after a clear
      assign stats_regs_info[link].search_hits   = clear_q ? '0 : hits_q;
      assign stats_regs_info[link].search_misses = clear_q ? '0 : misses_q;
      assign stats_regs_info[link].dropped       = clear_q ? '0 : dropped_q;
      assign stats_regs_info[link].retunes_late  = clear_q ? '0 : late_q;
      assign stats_regs_info[link].snr           = clear_q ? '0 : snr_q;
      assign stats_regs_info[link].evm           = clear_q ? '0 : evm_q[EVM_STATE_W-1:EVM_FRAC];
      assign stats_regs_info[link].erased_bins   = clear_q ? '0 : erased_q;
      assign stats_regs_info[link].bursts        = clear_q ? '0 : bursts_q;

      // Interrupt causes
      assign cause_set.search_miss               = hop_stats_events[link].search_miss;
      assign cause_set.went_cold                 = hop_stats_events[link].went_cold;
      assign cause_set.dropped                   = sched_stats_dropped[link] | lost_event;
      assign cause_set.retune_late               = hop_stats_events[link].retune_late;
      assign cause_set.skew_error                = hop_stats_events[link].skew_error;
      assign cause_set.burst                     = burst_event;
      assign cause_set.set_refused               = set_stats_refused[link];
      assign cause_set.proposal_change           = quality_stats_change[link];

      // A cause that sets in the cycle of its acknowledge stays set.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          status_q <= '0;
        end else begin
          status_q <= (status_q & ~regs_stats_irq_ack[link]) | cause_set;
        end
      end

      assign stats_regs_irq_status[link]  = status_q;
      assign stats_regs_irq_pending[link] = |(status_q & regs_stats_irq_enable[link]);
    end else begin : g_unused
      logic unused_link_inputs;
      assign unused_link_inputs = ^{hop_stats_events[link], sched_stats_dropped[link],
          quality_stats_change[link], regs_stats_clear[link], regs_stats_irq_ack[link],
          regs_stats_irq_enable[link], set_stats_refused[link]};

      assign evm_state[link] = '0;
      assign evm_hit[link] = 1'b0;
      assign stats_regs_info[link] = '0;
      assign stats_regs_irq_status[link] = '0;
      assign stats_regs_irq_pending[link] = 1'b0;
    end
  end

  // Interrupt line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |stats_regs_irq_pending;
    end
  end

endmodule
