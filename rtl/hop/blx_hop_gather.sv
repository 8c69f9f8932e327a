// Per-hop gathering of the quality table's inputs. Each link has two hop slots, picked by the
// parity of the hop counter, and its apply point clears the new hop's slot and loads it with the
// hop's settings and set. The hop's search result, decision errors and burst verdicts fill the
// slot, and once the hop's last packet has been written to the output FIFO the slot leaves as the
// hop's end descriptor. Pending hop ends of different links are served in rotating order.
module blx_hop_gather
  import blx_pkg::*;
  import blx_hopset_pkg::*;
#(
    parameter int NUM_LINKS = MAX_LINKS
) (
    input logic clk,
    input logic rst_n,

    // Apply points, with the settings and set of the hop that starts
    input logic                 [MAX_LINKS-1:0]                    hop_regs_apply,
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

  // Rotating choice among the links with a hop end waiting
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

  // Hop slots
  blx_hop_end_t [MAX_LINKS-1:0][HOP_SLOTS-1:0] slot_end;
  logic         [MAX_LINKS-1:0]                end_parity;

  for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
    if (link < NUM_LINKS) begin : g_used
      logic pending_q;
      logic pending_parity_q;
      logic end_here;

      assign end_here = end_valid_d2 && (end_link_d2 == LINK_W'(link));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
        end else if (end_here) begin
          pending_q <= 1'b1;
        end else if (out_load && end_grant[link]) begin
          pending_q <= 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_parity_q <= 1'b0;
        end else if (end_here) begin
          pending_parity_q <= end_parity_d2;
        end
      end

      assign end_pending[link] = pending_q;
      assign end_parity[link]  = pending_parity_q;

      for (genvar slot = 0; slot < HOP_SLOTS; slot++) begin : g_slot
        logic                                      apply_here;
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

        assign apply_here = hop_regs_apply[link] && (apply_parity[link] == 1'(slot));
        assign result_here = pool_result_valid && (pool_result.link == LINK_W'(link)) &&
            (pool_result.hop[0] == 1'(slot));
        assign stats_here = stats_valid_q && (stats_link_q == LINK_W'(link)) &&
            (stats_parity_q == 1'(slot));

        // Settings and set of the hop
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cfg_q         <= QUALITY_CFG_RESET;
            floor_level_q <= '0;
            set_q         <= '1;
          end else if (apply_here) begin
            cfg_q         <= apply_cfg[link];
            floor_level_q <= apply_floor_level[link];
            set_q         <= apply_set[link];
          end
        end

        // Search outcome
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            result_seen_q <= 1'b0;
          end else if (apply_here) begin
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
          end else if (apply_here) begin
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
      assign unused_link_inputs = ^{hop_regs_apply[link], apply_parity[link], apply_cfg[link],
          apply_floor_level[link], apply_set[link], end_grant[link]};

      assign end_pending[link] = 1'b0;
      assign end_parity[link] = 1'b0;
      assign slot_end[link] = '0;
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
      hop_end <= slot_end[end_grant_link][end_parity[end_grant_link]];
    end
  end

endmodule
