// Soft demapper, beat packer, output FIFO and the LLR stream.
// Equalized bins become CSI-weighted LLRs, which are packed ten to a beat and written into the
// output FIFO together with each symbol's TUSER. A dropped symbol from the scheduler is written as
// one beat of zero LLRs in a cycle in which the packer writes nothing, so the datapath never
// stalls. A symbol that the FFT feed lost is written in the same form after its last bin. The
// scheduler reserves FIFO space at admission and gets one credit back per beat read, and a lost
// symbol's unused beats are handed back in cycles without a read.
module blx_demapper
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    // Equalized bins
    input logic         mmse_demap_valid,
    input logic         mmse_demap_first,
    input logic         mmse_demap_last,
    input blx_sym_hdr_t mmse_demap_hdr,
    input blx_eq_bin_t  mmse_demap_bin,

    // Dropped symbols
    input  logic      sched_demap_drop_valid,
    output logic      sched_demap_drop_ready,
    // The epoch of a dropped symbol is not carried on the stream
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_drop_t sched_demap_drop,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scheduler feedback
    output logic              demap_sched_credit,
    output logic              demap_sched_done_valid,
    output logic [LINK_W-1:0] demap_sched_done_link,

    // Decision error per symbol
    output logic              demap_stats_valid,
    output logic [LINK_W-1:0] demap_stats_link,
    output logic [      15:0] demap_stats_err,
    output logic              demap_stats_hop_parity,

    // Lost symbol written as a dropped one
    output logic              demap_stats_lost_valid,
    output logic [LINK_W-1:0] demap_stats_lost_link,

    // Last packet of a hop written into the output FIFO
    output logic              demap_hop_end_valid,
    output logic [LINK_W-1:0] demap_hop_end_link,
    output logic              demap_hop_end_parity,

    // LLR stream
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic                  m_axis_llr_tlast,
    output logic [LLR_USER_W-1:0] m_axis_llr_tuser
);

  localparam int TAG_W = 2 + $bits(blx_sym_hdr_t);
  localparam int ENERGY_W = 2 * (EQ_W + 1) + 1;
  localparam int ERR_SHIFT = 12;
  localparam int ERR_W = 16;
  localparam int SUM_W = ERR_SHIFT + ERR_W;
  localparam int ENTRY_W = LLR_USER_W + 1 + LLR_DATA_W;
  localparam int FIFO_COUNT_W = $clog2(OUT_FIFO_DEPTH + 3);

  // LLRs and decision error
  logic llr_valid;
  logic [3:0][LLR_W-1:0] llr;
  logic [TAG_W-1:0] llr_tag;
  logic energy_valid;
  logic [ENERGY_W-1:0] energy;
  logic [TAG_W-1:0] energy_tag;
  // Epochs are not carried on the stream, and the error sum needs only the link
  /* verilator lint_off UNUSEDSIGNAL */
  blx_sym_hdr_t llr_hdr;
  blx_sym_hdr_t energy_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic llr_first;
  logic llr_last;
  logic energy_first;
  logic energy_last;

  blx_demap_llr #(
      .TAG_W(TAG_W)
  ) u_llr (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (mmse_demap_valid),
      .in_bin      (mmse_demap_bin),
      .in_mod16    (mmse_demap_hdr.mod16),
      .in_tag      ({mmse_demap_first, mmse_demap_last, mmse_demap_hdr}),
      .llr_valid   (llr_valid),
      .llr         (llr),
      .llr_tag     (llr_tag),
      .energy_valid(energy_valid),
      .energy      (energy),
      .energy_tag  (energy_tag)
  );

  assign {llr_first, llr_last, llr_hdr} = llr_tag;
  assign {energy_first, energy_last, energy_hdr} = energy_tag;

  // Beat packing
  blx_llr_user_t llr_user;
  logic beat_valid;
  logic [LLR_DATA_W-1:0] beat_data;
  logic beat_last;
  blx_llr_user_t beat_user;

  always_comb begin
    llr_user = '0;
    llr_user.link = llr_hdr.link;
    llr_user.symbol = llr_hdr.symbol;
    llr_user.hop = llr_hdr.hop;
    llr_user.mod16 = llr_hdr.mod16;
    llr_user.acq_miss = llr_hdr.acq_miss;
  end

  blx_llr_packer u_packer (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (llr_valid && !llr_hdr.lost),
      .in_first  (llr_first),
      .in_last   (llr_last),
      .in_mod16  (llr_hdr.mod16),
      .in_llr    (llr),
      .in_user   (llr_user),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .beat_last (beat_last),
      .beat_user (beat_user)
  );

  // Lost symbols
  // The beat is written a cycle after the last bin, where the packer would write its last beat,
  // and the packer is idle then because the link's bins leave 20 cycles apart.
  logic lost_write;
  logic lost_mod16;
  blx_llr_user_t lost_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_write <= 1'b0;
    end else begin
      lost_write <= llr_valid && llr_last && llr_hdr.lost;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_valid && llr_last) begin
      lost_user <= '0;
      lost_user.link <= llr_hdr.link;
      lost_user.symbol <= llr_hdr.symbol;
      lost_user.hop <= llr_hdr.hop;
      lost_user.dropped <= 1'b1;
      lost_mod16 <= llr_hdr.mod16;
    end
  end

  assign demap_stats_lost_valid = lost_write;
  assign demap_stats_lost_link  = lost_user.link;

  // FIFO write: packed beats first, dropped symbols between packets
  blx_llr_user_t drop_user;
  logic drop_accept;
  logic fifo_write;
  logic [ENTRY_W-1:0] fifo_entry;
  logic [ENTRY_W-1:0] fifo_head;
  // Occupancy is watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic packet_open;

  always_comb begin
    drop_user = '0;
    drop_user.link = sched_demap_drop.link;
    drop_user.symbol = sched_demap_drop.symbol;
    drop_user.hop = sched_demap_drop.hop;
    drop_user.dropped = 1'b1;
  end

  // A dropped symbol must not split another link's packet on the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
    end else if (beat_valid) begin
      packet_open <= !beat_last;
    end
  end

  assign sched_demap_drop_ready = !beat_valid && !lost_write && !packet_open && !init_busy;
  assign drop_accept = sched_demap_drop_valid && sched_demap_drop_ready;
  assign fifo_write = beat_valid || lost_write || drop_accept;

  always_comb begin
    if (beat_valid) begin
      fifo_entry = {beat_user, beat_last, beat_data};
    end else if (lost_write) begin
      fifo_entry = {lost_user, 1'b1, LLR_DATA_W'(0)};
    end else begin
      fifo_entry = {drop_user, 1'b1, LLR_DATA_W'(0)};
    end
  end

  blx_out_fifo #(
      .DEPTH(OUT_FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_write),
      .in_data  (fifo_entry),
      .out_valid(m_axis_llr_tvalid),
      .out_ready(m_axis_llr_tready),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  assign {m_axis_llr_tuser, m_axis_llr_tlast, m_axis_llr_tdata} = fifo_head;

  // Hop end, on the FIFO write of the last beat of data symbol 13, processed or dropped
  localparam logic [SYMBOL_W-1:0] LAST_SYMBOL = SYMBOL_W'(NUM_DATA_SYMBOLS - 1);

  logic beat_ends_hop;
  logic drop_ends_hop;
  logic lost_ends_hop;

  assign beat_ends_hop = beat_valid && beat_last && (beat_user.symbol == LAST_SYMBOL);
  assign lost_ends_hop = lost_write && (lost_user.symbol == LAST_SYMBOL);
  assign drop_ends_hop = drop_accept && (sched_demap_drop.symbol == LAST_SYMBOL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_hop_end_valid <= 1'b0;
    end else begin
      demap_hop_end_valid <= beat_ends_hop || lost_ends_hop || drop_ends_hop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_hop_end_link   <= '0;
      demap_hop_end_parity <= 1'b0;
    end else if (beat_ends_hop || drop_ends_hop) begin
      demap_hop_end_link   <= beat_valid ? beat_user.link : sched_demap_drop.link;
      demap_hop_end_parity <= beat_valid ? beat_user.hop[0] : sched_demap_drop.hop[0];
    end else if (lost_ends_hop) begin
      demap_hop_end_link   <= lost_user.link;
      demap_hop_end_parity <= lost_user.hop[0];
    end
  end

  // Completions and credits
  assign demap_sched_done_valid = (beat_valid && beat_last) || lost_write;
  assign demap_sched_done_link  = beat_valid ? beat_user.link : lost_user.link;

  // Unused beats of lost symbols
  logic credit_read;
  logic refund_now;
  logic [CREDIT_W-1:0] refund_count;

  assign credit_read = m_axis_llr_tvalid && m_axis_llr_tready;
  assign refund_now  = !credit_read && (refund_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_count <= '0;
    end else begin
      refund_count <= refund_count - CREDIT_W'(refund_now)
          + (lost_write ? CREDIT_W'(blx_beats(lost_mod16) - BEATS_W'(BEATS_DROPPED)) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_sched_credit <= 1'b0;
    end else begin
      demap_sched_credit <= credit_read || refund_now;
    end
  end

  // Decision error energy per symbol
  // Every term is positive, so we keep the sum below the saturation point and a flag that it was
  // reached, which shortens the adder.
  logic [SUM_W-1:0] error_sum;
  logic error_over;
  logic [SUM_W:0] error_total;
  logic error_total_over;

  assign error_total = (energy_first ? '0 : (SUM_W + 1)'(error_sum)) + (SUM_W + 1)'(energy[SUM_W-1:0]);
  assign error_total_over = (!energy_first && error_over) || (energy[ENERGY_W-1:SUM_W] != '0)
      || error_total[SUM_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sum  <= '0;
      error_over <= 1'b0;
    end else if (energy_valid) begin
      error_sum  <= error_total[SUM_W-1:0];
      error_over <= error_total_over;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_stats_valid <= 1'b0;
      demap_stats_link <= '0;
      demap_stats_err <= '0;
      demap_stats_hop_parity <= 1'b0;
    end else begin
      demap_stats_valid <= energy_valid && energy_last && !energy_hdr.lost;
      if (energy_valid && energy_last) begin
        demap_stats_link <= energy_hdr.link;
        demap_stats_hop_parity <= energy_hdr.hop[0];
        demap_stats_err <= error_total_over ? '1 : error_total[SUM_W-1:ERR_SHIFT];
      end
    end
  end

endmodule
