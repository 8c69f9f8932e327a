// Per-hop gathering of the quality table's inputs. Each link has two hop slots, picked by the
// parity of the hop counter, and its apply point or start loads the new hop's slot with the hop's
// settings and set. The hop's search result, decision errors and burst verdicts fill the slot,
// and the slot leaves as the hop's end descriptor when the hop's last packet has been written to
// the output FIFO, or at the apply point that reclaims the slot two hops later if that comes
// first. Bookings of a link leave in its hop order, those of different links in rotating order.
module blx_hop_gather
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic clk,
    input logic rst_n,

    // Apply points and starts, with the settings and set of the hop that starts
    input logic                 [MAX_LINKS-1:0]                    hop_regs_apply,
    input logic                 [MAX_LINKS-1:0]                    apply_start,
    input logic                 [MAX_LINKS-1:0]                    apply_parity,
    input blx_hop_quality_cfg_t [MAX_LINKS-1:0]                    apply_cfg,
    input logic                 [MAX_LINKS-1:0][FLOOR_LEVEL_W-1:0] apply_floor_level,
    input blx_freq_set_t        [MAX_LINKS-1:0]                    apply_set,

    // Floor level of every hop slot, taken by the pool with a grant
    output logic [MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] slot_floor_level,

    // Search results
    input logic               pool_result_valid,
    // Only the link, hop, frequency and verdicts of a result are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_search_result_t pool_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Burst verdicts of the equalizer, one per job
    input logic              eq_stats_erase_valid,
    input logic [LINK_W-1:0] eq_stats_erase_link,
    input logic              eq_stats_erase_burst,

    // Decision error per equalized symbol
    input logic               demap_stats_valid,
    input logic [ LINK_W-1:0] demap_stats_link,
    input logic               demap_stats_hop_parity,
    input logic [SCORE_W-1:0] demap_stats_err,

    // Last packet of a hop written into the output FIFO
    input logic              demap_hop_end_valid,
    input logic [LINK_W-1:0] demap_hop_end_link,
    input logic              demap_hop_end_parity,

    // To the quality table
    output logic         hop_end_valid,
    input  logic         hop_end_ready,
    output blx_hop_end_t hop_end
);

  localparam int BURST_DEPTH = 4;
  localparam int BURST_PTR_W = $clog2(BURST_DEPTH);
  localparam int BURST_COUNT_W = BURST_PTR_W + 1;

  // Hops booked at a reclaim that still owe their ends. 23 bits count the hops of 2^32 samples at
  // the shortest slot of 639 samples, so the count cannot wrap before the link's sample count.
  localparam int OWED_W = 23;

  // Cycles between two hop ends of a link that the quality table takes
  localparam int MIN_SPACING = 16;
  localparam int GAP_W = $clog2(MIN_SPACING);

  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic              burst;
  } burst_entry_t;

  // Burst verdicts in job order
  burst_entry_t [BURST_DEPTH-1:0] burst_fifo_q;
  logic [BURST_PTR_W-1:0] burst_write_ptr_q;
  logic [BURST_PTR_W-1:0] burst_read_ptr_q;
  logic [BURST_COUNT_W-1:0] burst_fill_q;
  logic burst_pop;
  // The link of a verdict is checked against its error by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  burst_entry_t burst_head;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (eq_stats_erase_valid) begin
      burst_fifo_q[burst_write_ptr_q] <= '{
          link: eq_stats_erase_link,
          burst: eq_stats_erase_burst
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_write_ptr_q <= '0;
    end else if (eq_stats_erase_valid) begin
      burst_write_ptr_q <= burst_write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_read_ptr_q <= '0;
    end else if (burst_pop) begin
      burst_read_ptr_q <= burst_read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_fill_q <= '0;
    end else if (eq_stats_erase_valid != burst_pop) begin
      burst_fill_q <= eq_stats_erase_valid ? burst_fill_q + 1'b1 : burst_fill_q - 1'b1;
    end
  end

  assign burst_head = burst_fifo_q[burst_read_ptr_q];

  // Decision errors, registered before they meet their burst verdict
  logic               stats_valid_q;
  logic [ LINK_W-1:0] stats_link_q;
  logic               stats_parity_q;
  logic [SCORE_W-1:0] stats_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_valid_q <= 1'b0;
    end else begin
      stats_valid_q <= demap_stats_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_link_q   <= '0;
      stats_parity_q <= 1'b0;
      stats_err_q    <= '0;
    end else if (demap_stats_valid) begin
      stats_link_q   <= demap_stats_link;
      stats_parity_q <= demap_stats_hop_parity;
      stats_err_q    <= demap_stats_err;
    end
  end

  assign burst_pop = stats_valid_q;

  // Hop ends, delayed until the last symbol's error has been added to its slot
  logic              end_valid_d1;
  logic              end_valid_d2;
  logic [LINK_W-1:0] end_link_d1;
  logic [LINK_W-1:0] end_link_d2;
  logic              end_parity_d1;
  logic              end_parity_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_d1 <= 1'b0;
      end_valid_d2 <= 1'b0;
    end else begin
      end_valid_d1 <= demap_hop_end_valid;
      end_valid_d2 <= end_valid_d1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_link_d1   <= '0;
      end_parity_d1 <= 1'b0;
    end else if (demap_hop_end_valid) begin
      end_link_d1   <= demap_hop_end_link;
      end_parity_d1 <= demap_hop_end_parity;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_link_d2   <= '0;
      end_parity_d2 <= 1'b0;
    end else if (end_valid_d1) begin
      end_link_d2   <= end_link_d1;
      end_parity_d2 <= end_parity_d1;
    end
  end

  // Rotating choice among the links with a booking waiting
  logic [MAX_LINKS-1:0] end_pending;
  logic [MAX_LINKS-1:0] end_grant;
  logic                 end_grant_valid;
  logic [   LINK_W-1:0] end_grant_link;
  logic                 out_load;

  assign out_load = end_grant_valid && (!hop_end_valid || hop_end_ready);

  blx_rr_arbiter #(
      .N(MAX_LINKS)
  ) u_end_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (end_pending),
      .grant_accept(out_load),
      .grant       (end_grant),
      .grant_valid (end_grant_valid),
      .grant_index (end_grant_link)
  );

  // Hop slots and the bookings of each link. The checker reads the states, and links beyond the
  // build's count leave theirs unread.
  /* verilator lint_off UNUSEDSIGNAL */
  blx_hop_end_t [MAX_LINKS-1:0][HOP_SLOTS-1:0] slot_end;
  logic         [MAX_LINKS-1:0]                end_take;
  logic         [MAX_LINKS-1:0]                end_skip;
  logic         [MAX_LINKS-1:0]                held_load;
  logic         [MAX_LINKS-1:0]                held_take;
  logic         [MAX_LINKS-1:0]                owed_step;
  logic         [MAX_LINKS-1:0]                owed_any;
  logic         [MAX_LINKS-1:0]                owed_nonzero;
  logic         [MAX_LINKS-1:0]                stats_keep;
  logic         [MAX_LINKS-1:0]                waiting;
  logic         [MAX_LINKS-1:0]                end_parity;
  logic         [MAX_LINKS-1:0]                held_valid;
  logic         [MAX_LINKS-1:0][HOP_SLOTS-1:0] slot_live;
  logic         [MAX_LINKS-1:0]                owed_full;
  /* verilator lint_on UNUSEDSIGNAL */
  blx_hop_end_t [MAX_LINKS-1:0]                link_end;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      logic                 apply_here;
      logic                 apply_slot;
      logic                 end_here;
      logic                 end_reload;
      logic                 pending_move;
      logic                 taken;
      logic                 pending_q;
      logic                 pending_parity_q;
      logic                 held_valid_q;
      blx_hop_end_t         held_q;
      logic [HOP_SLOTS-1:0] live_q;
      logic [HOP_SLOTS-1:0] closed_q;
      logic                 held_capture;
      logic [   OWED_W-1:0] owed_base_q;
      logic                 owed_up_q;
      logic                 owed_down_q;
      logic [   OWED_W-1:0] owed_count;
      logic                 owed_one;
      logic                 owed_any_q;
      logic [    GAP_W-1:0] gap_q;

      assign apply_here = hop_regs_apply[link];
      assign apply_slot = apply_parity[link];
      assign end_here   = end_valid_d2 && (end_link_d2 == LINK_W'(link));
      assign taken      = out_load && end_grant[link];

      // While hops booked at a reclaim still owe their ends, every end and error of the link
      // belongs to one of them, because a link's ends and errors come in its hop order.
      assign owed_any[link]     = owed_any_q;
      assign owed_nonzero[link] = owed_count != '0;
      assign owed_full[link]    = owed_count == '1;
      assign end_skip[link]     = end_here && owed_any[link];
      assign end_take[link]     = end_here && !owed_any[link];

      // Reclaim of a slot. A hop whose next apply point has come has closed all of its windows
      // and is booked here if its end has not come yet. A hop that is still open at a start was
      // aborted by a stop or a skew error and is never booked.
      assign end_reload   = end_take[link] && apply_here && (end_parity_d2 == apply_slot);
      assign owed_step[link] = apply_here && live_q[apply_slot] && closed_q[apply_slot] &&
          !end_reload;
      assign pending_move = apply_here && pending_q && (pending_parity_q == apply_slot) &&
          !(taken && !held_valid_q);
      assign held_load[link] = owed_step[link] || pending_move || end_reload;
      // The descriptor's data also loads when the pending hop leaves for the table in the same
      // cycle, which keeps the arbiter's grant off its enable. held_valid_q stays low then, so
      // that copy is never read.
      assign held_capture = apply_here && (owed_step[link] || end_reload || (pending_q &&
          (pending_parity_q == apply_slot)));
      assign held_take[link] = taken && held_valid_q;
      assign stats_keep[link] = !owed_any[link] && !owed_step[link];

      // Ended hop waiting in its slot
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
        end else if (end_take[link] && !end_reload) begin
          pending_q <= 1'b1;
        end else if (pending_move || (taken && !held_valid_q)) begin
          pending_q <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_parity_q <= 1'b0;
        end else if (end_take[link]) begin
          pending_parity_q <= end_parity_d2;
        end
      end

      // Booked hop whose slot was reclaimed before the table took it
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_valid_q <= 1'b0;
        end else if (held_load[link]) begin
          held_valid_q <= 1'b1;
        end else if (held_take[link]) begin
          held_valid_q <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= '0;
        end else if (held_capture) begin
          held_q <= slot_end[link][apply_slot];
        end
      end

      // Slot states. An apply point closes the other slot's hop, a start aborts it.
      for (genvar slot = 0; slot < HOP_SLOTS; slot++) begin : g_state
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            live_q[slot]   <= 1'b0;
            closed_q[slot] <= 1'b0;
          end else if (apply_here) begin
            live_q[slot]   <= (apply_slot == 1'(slot)) ||
                (live_q[slot] && !apply_start[link] && !(end_take[link] &&
                                                         (end_parity_d2 == 1'(slot))));
            closed_q[slot] <= (apply_slot != 1'(slot)) && !apply_start[link];
          end else if (end_take[link] && (end_parity_d2 == 1'(slot))) begin
            live_q[slot] <= 1'b0;
          end
        end
      end

      // Count of owed ends, kept as the last cycle's count in owed_base_q and that cycle's step
      // up or down in two flags. The step and the skip come late in the cycle, from the apply
      // point and the end decode, so they only load the flags, and the add reads registers alone.
      assign owed_count = owed_up_q ? owed_base_q + 1'b1 :
          owed_down_q ? owed_base_q - 1'b1 : owed_base_q;
      assign owed_one   = owed_up_q ? (owed_base_q == '0) :
          owed_down_q ? (owed_base_q == OWED_W'(2)) : (owed_base_q == OWED_W'(1));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_base_q <= '0;
          owed_up_q   <= 1'b0;
          owed_down_q <= 1'b0;
        end else begin
          owed_base_q <= owed_count;
          owed_up_q   <= owed_step[link] && !end_skip[link];
          owed_down_q <= end_skip[link] && !owed_step[link];
        end
      end

      // We keep the count's zero test in a flag of its own. A skipped end without a step leaves
      // the count above zero unless it was one.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_any_q <= 1'b0;
        end else if (owed_step[link]) begin
          owed_any_q <= 1'b1;
        end else if (end_skip[link]) begin
          owed_any_q <= !owed_one;
        end
      end

      // The table needs MIN_SPACING cycles between two hop ends of a link, which only bookings
      // at a reclaim can bring that close, so we hold the link back after each one.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gap_q <= '0;
        end else if (taken) begin
          gap_q <= GAP_W'(MIN_SPACING - 2);
        end else if ((gap_q != '0) && !(hop_end_valid && (hop_end.link == LINK_W'(link)))) begin
          gap_q <= gap_q - 1'b1;
        end
      end

      assign waiting[link]     = pending_q;
      assign end_pending[link] = (held_valid_q || pending_q) && (gap_q == '0);
      assign end_parity[link]  = pending_parity_q;
      assign held_valid[link]  = held_valid_q;
      assign slot_live[link]   = live_q;
      assign link_end[link]    = held_valid_q ? held_q : slot_end[link][pending_parity_q];

      for (genvar slot = 0; slot < HOP_SLOTS; slot++) begin : g_slot
        logic                                      load_here;
        logic                                      result_here;
        logic                                      stats_here;
        blx_hop_quality_cfg_t                      cfg_q;
        logic                 [ FLOOR_LEVEL_W-1:0] floor_level_q;
        blx_freq_set_t                             set_q;
        logic                                      result_seen_q;
        logic                 [        FREQ_W-1:0] freq_q;
        logic                                      warm_q;
        logic                                      miss_q;
        logic                                      quiet_q;
        logic                 [     ERR_SUM_W-1:0] err_sum_q;
        logic                 [SYMBOL_COUNT_W-1:0] clean_count_q;
        logic                 [SYMBOL_COUNT_W-1:0] burst_count_q;

        assign load_here = apply_here && (apply_slot == 1'(slot));
        assign result_here = pool_result_valid && (pool_result.link == LINK_W'(link)) &&
            (pool_result.hop[0] == 1'(slot));
        assign stats_here = stats_valid_q && (stats_link_q == LINK_W'(link)) &&
            (stats_parity_q == 1'(slot)) && stats_keep[link];

        // Settings and set of the hop
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_q         <= QUALITY_CFG_RESET;
            floor_level_q <= '0;
            set_q         <= '1;
          end else if (load_here) begin
            cfg_q         <= apply_cfg[link];
            floor_level_q <= apply_floor_level[link];
            set_q         <= apply_set[link];
          end
        end

        // Search outcome
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            result_seen_q <= 1'b0;
          end else if (load_here) begin
            result_seen_q <= 1'b0;
          end else if (result_here) begin
            result_seen_q <= 1'b1;
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            freq_q  <= '0;
            warm_q  <= 1'b0;
            miss_q  <= 1'b0;
            quiet_q <= 1'b0;
          end else if (result_here) begin
            freq_q  <= pool_result.freq;
            warm_q  <= !pool_result.cold;
            miss_q  <= !pool_result.hit;
            quiet_q <= pool_result.quiet;
          end
        end

        // Symbol sums
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            err_sum_q     <= '0;
            clean_count_q <= '0;
            burst_count_q <= '0;
          end else if (load_here) begin
            err_sum_q     <= '0;
            clean_count_q <= '0;
            burst_count_q <= '0;
          end else if (stats_here && burst_head.burst) begin
            burst_count_q <= burst_count_q + 1'b1;
          end else if (stats_here) begin
            err_sum_q     <= err_sum_q + ERR_SUM_W'(stats_err_q);
            clean_count_q <= clean_count_q + 1'b1;
          end
        end

        always_comb begin
          slot_end[link][slot]             = '0;
          slot_end[link][slot].link        = LINK_W'(link);
          slot_end[link][slot].freq        = result_seen_q ? freq_q : '0;
          slot_end[link][slot].set         = set_q;
          slot_end[link][slot].cfg         = cfg_q;
          slot_end[link][slot].err_sum     = err_sum_q;
          slot_end[link][slot].clean_count = clean_count_q;
          slot_end[link][slot].burst_count = burst_count_q;
          slot_end[link][slot].acq_miss    = result_seen_q && miss_q;
          slot_end[link][slot].quiet       = result_seen_q && quiet_q;
          slot_end[link][slot].warm        = result_seen_q && warm_q;
        end

        assign slot_floor_level[link][slot] = floor_level_q;
      end
    end else begin : g_unused
      logic unused_link_inputs;
      assign unused_link_inputs = ^{hop_regs_apply[link], apply_start[link], apply_parity[link],
          apply_cfg[link], apply_floor_level[link], apply_set[link], end_grant[link]};

      assign end_pending[link] = 1'b0;
      assign end_parity[link] = 1'b0;
      assign end_take[link] = 1'b0;
      assign end_skip[link] = 1'b0;
      assign held_load[link] = 1'b0;
      assign held_valid[link] = 1'b0;
      assign held_take[link] = 1'b0;
      assign slot_live[link] = '0;
      assign owed_step[link] = 1'b0;
      assign owed_any[link] = 1'b0;
      assign owed_nonzero[link] = 1'b0;
      assign owed_full[link] = 1'b0;
      assign stats_keep[link] = 1'b0;
      assign waiting[link] = 1'b0;
      assign slot_end[link] = '0;
      assign link_end[link] = '0;
      assign slot_floor_level[link] = '0;
    end
  end

  // Descriptor register, held until the table takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_end_valid <= 1'b0;
    end else if (out_load) begin
      hop_end_valid <= 1'b1;
    end else if (hop_end_ready) begin
      hop_end_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_end <= '0;
    end else if (out_load) begin
      hop_end <= link_end[end_grant_link];
    end
  end

endmodule
