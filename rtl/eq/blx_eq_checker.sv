// Assertions of the equalizer unit
`ifndef SYNTHESIS
module blx_eq_checker
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      init_busy,
    input logic                      fft_est_valid,
    input logic                      fft_est_antenna,
    input logic                      fft_exp_valid,
    input logic                      fft_exp_antenna,
    input blx_fft_job_t              fft_exp_job,
    input logic                      fft_data_valid,
    input logic                      fft_data_antenna,
    input logic                      mmse_demap_valid,
    input logic                      mmse_demap_first,
    input logic                      mmse_demap_last,
    input logic                      mmse_demap_lost,
    input logic                      capture_marker,
    input logic                      capture_closing,
    input logic                      symbol_loading,
    input logic                      context_loading,
    input logic                      bin_context_valid,
    input logic                      bin_coef_valid,
    input logic                      noise_recip_valid,
    input logic                      noise_recip_zero,
    input logic                      capture_valid,
    input logic                      capture_due,
    input logic                      den_recip_valid,
    input logic                      den_recip_zero,
    input logic                      step_read,
    input logic                      step_usable,
    input logic                      step_valid,
    input logic                      step_steady,
    input logic                      step_write,
    input logic         [LINK_W-1:0] step_write_link,
    input logic                      step_burst,
    input logic                      step_follows,
    input logic                      est_trk_cpe_valid,
    input logic                      cpe_burst,
    input logic                      cpe_zero,
    input logic                      burst_valid,
    input logic                      burst_due,
    input logic                      burst_stream,
    input logic                      burst_enable,
    input logic                      burst_run_full,
    input logic                      burst_level,
    input logic                      decision_valid,
    input logic                      factor_read,
    input logic         [       4:0] factor_bin,
    input logic         [       1:0] factor_class,
    input logic                      product_valid,
    input logic                      product_burst,
    input logic                      mmse_demap_erased,
    input logic                      eq_stats_erase_valid,
    input logic         [       4:0] eq_stats_erase_bins,
    input logic                      eq_stats_erase_burst,
    input logic         [STREAM_W-1:0] track_read_stream,
    input logic                      track_record_valid,
    input logic                      track_record_first,
    input logic                      track_flag_first,
    input logic                      track_pass_a,
    input logic                      track_pass_b,
    input logic                      track_pass_first,
    input logic                      track_turn_ready,
    input logic                      track_stream_write,
    input logic         [STREAM_W-1:0] track_stream_write_index,
    input logic                      track_ram_read,
    input logic         [STREAM_W-1:0] track_ram_read_stream,
    input logic                      track_ram_write,
    input logic                      track_ram_write_last,
    input logic         [STREAM_W-1:0] track_ram_write_stream,
    input logic                      state_write,
    input logic         [STREAM_W-1:0] state_write_stream,
    input logic                      step_store_write,
    input logic                      turn_write,
    input logic         [LINK_W-1:0] turn_write_link,
    input logic                      est_stats_valid,
    input logic         [LINK_W-1:0] est_stats_link,

    // Register copies and the originals they must equal
    input logic                                                   implied_copy_valid,
    input blx_eq_pkg::blx_eq_track_bin_t [NUM_ANTENNAS-1:0]       implied_bin,
    input logic [NUM_ANTENNAS-1:0][3:0][3:0][BIN_W/2-1:0]         implied_mant_copies,
    input logic [NUM_ANTENNAS-1:0][3:0][3:0][BIN_W/2-1:0]         implied_factor_copies,
    input logic                                                   read_copy_valid,
    input logic [blx_eq_pkg::EQ_STEP_W-1:0]                       read_turn_re,
    input logic [blx_eq_pkg::EQ_STEP_W-1:0]                       read_turn_im,
    input logic [3:0][blx_eq_pkg::EQ_STEP_W/2-1:0]                read_turn_re_copies,
    input logic [3:0][blx_eq_pkg::EQ_STEP_W/2-1:0]                read_turn_im_copies,
    input logic [3:0][blx_eq_pkg::EQ_STEP_W/2-1:0]                read_sine_re_copies,
    input logic [3:0][blx_eq_pkg::EQ_STEP_W/2-1:0]                read_sine_im_copies,
    input logic [3:0][blx_eq_pkg::EQ_COEF_W/2-1:0]                read_cos_re_copies,
    input logic [3:0][blx_eq_pkg::EQ_COEF_W/2-1:0]                read_cos_im_copies,
    input logic [3:0][blx_eq_pkg::EQ_COEF_W/2-1:0]                read_sin_re_copies,
    input logic [3:0][blx_eq_pkg::EQ_COEF_W/2-1:0]                read_sin_im_copies,
    input logic                                                   decision_copy_valid,
    input logic [1:0][ blx_eq_pkg::EQ_DEC_C_W-1:0]                decision_csi_copies,
    input logic [1:0][blx_eq_pkg::EQ_FACTOR_W-1:0]                decision_factor_copies,
    input logic                                                   mmse_copy_valid,
    input logic [1:0][   blx_eq_pkg::EQ_NUM_W-1:0]                mmse_num_re_copies,
    input logic [1:0][   blx_eq_pkg::EQ_NUM_W-1:0]                mmse_num_im_copies,
    input logic [1:0][ blx_eq_pkg::EQ_RECIP_W-1:0]                mmse_recip_re_copies,
    input logic [1:0][ blx_eq_pkg::EQ_RECIP_W-1:0]                mmse_recip_im_copies,
    input logic                                                   turn_step_copy_valid,
    input logic [blx_eq_pkg::EQ_STEP_W-1:0]                       turn_step_re,
    input logic [blx_eq_pkg::EQ_STEP_W-1:0]                       turn_step_im,
    input logic                                                   turn_down,
    input logic [NUM_PILOTS-1:0][blx_eq_pkg::EQ_STEP_W-1:0]       turn_step_re_copies,
    input logic [NUM_PILOTS-1:0][blx_eq_pkg::EQ_STEP_W-1:0]       turn_step_im_copies,
    input logic [NUM_PILOTS-1:0][blx_eq_pkg::EQ_STEP_W-1:0]       turn_sine_re_copies,
    input logic [NUM_PILOTS-1:0][blx_eq_pkg::EQ_STEP_W-1:0]       turn_sine_im_copies,
    input logic [NUM_PILOTS-1:0]                                  turn_down_copies,
    input logic                                                   turn_copy_valid,
    input logic [NUM_PILOTS-1:0][1:0][blx_eq_pkg::EQ_STEP_W-1:0]  turn_re_cos_copies,
    input logic [NUM_PILOTS-1:0][1:0][blx_eq_pkg::EQ_STEP_W-1:0]  turn_im_cos_copies,
    input logic [NUM_PILOTS-1:0][1:0][blx_eq_pkg::EQ_STEP_W-1:0]  turn_re_sin_copies,
    input logic [NUM_PILOTS-1:0][1:0][blx_eq_pkg::EQ_STEP_W-1:0]  turn_im_sin_copies,
    input blx_eq_pkg::blx_eq_ref_t [NUM_PILOTS-1:0]               turn_pilot,
    input blx_eq_pkg::blx_eq_ref_t [NUM_PILOTS-1:0]               turn_pilot_copy
);

  localparam int MAX_DATA_GAP = 13;
  localparam int BIN_DELAY = blx_eq_pkg::EQ_DATA_DELAY + 1;
  localparam int CONTEXT_DELAY = BIN_DELAY + 6;
  localparam int MIN_EXP_SPACING = 32;
  // Channel tracking writes a link's channel up to about 122 cycles after the link's last exponent
  // beat, and the next job of the link reads it, so the rule of 60 cycles rose to 128
  localparam int MIN_LINK_SPACING = 128;

  // Cycles since the last exponent beat, and data beats since then
  logic [7:0] since_exp;
  logic [4:0] data_count;
  logic       exp_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_exp  <= '0;
      data_count <= '0;
      exp_seen   <= 1'b0;
    end else begin
      if (fft_exp_valid) begin
        since_exp <= 8'd1;
        exp_seen  <= 1'b1;
      end else if (since_exp != 8'hff) begin
        since_exp <= since_exp + 1'b1;
      end
      if (fft_exp_valid) data_count <= '0;
      else if (fft_data_valid) data_count <= data_count + 1'b1;
    end
  end

  // Input order
  a_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy |-> !fft_est_valid && !fft_exp_valid && !fft_data_valid);

  logic exp_antenna;

  always_ff @(posedge clk) begin
    if (fft_exp_valid) exp_antenna <= fft_exp_antenna;
  end

  a_data_antenna :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_data_valid |-> fft_data_antenna == exp_antenna);

  c_est_antenna_b :
  cover property (@(posedge clk) disable iff (!rst_n) fft_est_valid && fft_est_antenna);

  a_exp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_exp_valid && exp_seen |-> since_exp >= 8'(MIN_EXP_SPACING));

  // A link's next job comes only after the step of its last job is stored
  logic [31:0] cycle_count;
  logic [31:0] link_last_exp[MAX_LINKS];
  logic [MAX_LINKS-1:0] link_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      link_seen   <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
      if (fft_exp_valid) link_seen[fft_exp_job.job.link] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_exp_valid) link_last_exp[fft_exp_job.job.link] <= cycle_count;
  end

  a_link_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_exp_valid && !fft_exp_antenna && link_seen[fft_exp_job.job.link] |->
      cycle_count - link_last_exp[fft_exp_job.job.link] >= 32'(MIN_LINK_SPACING));

  // The step of a link's job is stored before the link's next job reads it
  logic [MAX_LINKS-1:0] step_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending <= '0;
    end else begin
      if (step_write) step_pending[step_write_link] <= 1'b0;
      if (fft_exp_valid && (NUM_ANTENNAS == 1 || fft_exp_antenna)) begin
        step_pending[fft_exp_job.job.link] <= 1'b1;
      end
    end
  end

  a_step_stored_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_exp_valid && !fft_exp_antenna |-> !step_pending[fft_exp_job.job.link]);

  a_exp_not_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_exp_valid && fft_data_valid));

  a_data_after_exp :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_data_valid |-> exp_seen && data_count < 5'(NUM_DATA_BINS));

  a_first_data_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_data_valid && data_count == 0 |-> since_exp <= 8'(MAX_DATA_GAP));

  a_data_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_data_valid && data_count < 5'(NUM_DATA_BINS - 1) |=> fft_data_valid);

  // Every exponent beat takes a symbol whose twelve estimation beats are in, and no closed symbol is
  // overwritten before its exponent beat
  logic capture_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) capture_closed <= 1'b0;
    else if (capture_closing) capture_closed <= 1'b1;
    else if (capture_marker) capture_closed <= 1'b0;
  end

  a_symbol_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_marker |-> capture_closed || capture_closing);

  a_symbol_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_closing && capture_closed |-> capture_marker);

  // The estimator takes the captured symbol at a fixed time after its exponent beat
  a_capture_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid == capture_due);

  // Each bin meets its own symbol's pilots, and six stages later its own symbol's reciprocal and
  // context: count symbols in at the exponent beat, pilot sets and contexts out of the estimator, and
  // follow each bin's symbol number through the bin delay
  logic [              7:0] symbols_in;
  logic [              7:0] symbols_ready;
  logic [              7:0] contexts_ready;
  logic [              7:0] bin_symbol     [CONTEXT_DELAY];
  logic [CONTEXT_DELAY-1:0] bin_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_in     <= '0;
      symbols_ready  <= '0;
      contexts_ready <= '0;
      bin_valid      <= '0;
    end else begin
      if (fft_exp_valid) symbols_in <= symbols_in + 1'b1;
      if (symbol_loading) symbols_ready <= symbols_ready + 1'b1;
      if (context_loading) contexts_ready <= contexts_ready + 1'b1;
      bin_valid <= {bin_valid[CONTEXT_DELAY-2:0], fft_data_valid};
    end
  end

  always_ff @(posedge clk) begin
    bin_symbol[0] <= symbols_in;
    for (int s = 1; s < CONTEXT_DELAY; s++) bin_symbol[s] <= bin_symbol[s-1];
  end

  a_bin_symbol_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      bin_coef_valid |-> bin_valid[BIN_DELAY-1] && bin_symbol[BIN_DELAY-1] == symbols_ready);

  a_bin_context_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      bin_context_valid |->
      bin_valid[CONTEXT_DELAY-1] && bin_symbol[CONTEXT_DELAY-1] == contexts_ready);

  // The noise floor and the +1 keep both reciprocals away from zero
  a_noise_recip_input :
  assert property (@(posedge clk) disable iff (!rst_n) noise_recip_valid |-> !noise_recip_zero);

  a_den_recip_input :
  assert property (@(posedge clk) disable iff (!rst_n) den_recip_valid |-> !den_recip_zero);

  // The pilots are blended only on a steady step, and a step is only steady when valid
  a_usable_step_steady :
  assert property (@(posedge clk) disable iff (!rst_n) step_read && step_usable |-> step_steady);

  a_steady_step_valid :
  assert property (@(posedge clk) disable iff (!rst_n) step_read && step_steady |-> step_valid);

  // Output packets: 20 consecutive beats
  logic [4:0] out_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_count <= '0;
    else if (mmse_demap_valid) out_count <= mmse_demap_last ? '0 : out_count + 1'b1;
  end

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_demap_valid |-> mmse_demap_first == (out_count == 0));

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_demap_valid |-> mmse_demap_last == (out_count == 5'(NUM_DATA_BINS - 1)));

  a_out_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_demap_valid && !mmse_demap_last |=> mmse_demap_valid);

  // Diversity jobs come as antenna A then antenna B of one job
  if (NUM_ANTENNAS == 2) begin : g_pairs
    logic         expect_b;
    blx_fft_job_t job_a;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_b <= 1'b0;
      end else if (fft_exp_valid) begin
        expect_b <= !fft_exp_antenna;
      end
    end

    always_ff @(posedge clk) begin
      if (fft_exp_valid && !fft_exp_antenna) job_a <= fft_exp_job;
    end

    a_antenna_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        fft_exp_valid |-> fft_exp_antenna == expect_b);

    a_same_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        fft_exp_valid && fft_exp_antenna |->
        fft_exp_job.job.link == job_a.job.link && fft_exp_job.job.symbol == job_a.job.symbol &&
        fft_exp_job.job.hop == job_a.job.hop);
  end else begin : g_single
    a_antenna_a :
    assert property (@(posedge clk) disable iff (!rst_n) fft_exp_valid |-> !fft_exp_antenna);
  end

  c_est_with_exp :
  cover property (@(posedge clk) disable iff (!rst_n) fft_est_valid && fft_exp_valid);

  // Erasure: the burst verdict, the run of bursts and the chain break
  a_burst_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid == burst_due);

  a_burst_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && burst_stream |-> burst_enable);

  a_burst_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && burst_stream |-> !burst_run_full);

  a_level_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid && burst_level |-> burst_run_full && burst_enable && !burst_stream);

  c_level :
  cover property (@(posedge clk) disable iff (!rst_n) burst_valid && burst_level);

  a_burst_breaks_chain :
  assert property (@(posedge clk) disable iff (!rst_n) step_read && step_burst |-> !step_follows);

  a_burst_cpe_zero :
  assert property (@(posedge clk) disable iff (!rst_n) est_trk_cpe_valid && cpe_burst |-> cpe_zero);

  c_burst_cpe :
  cover property (@(posedge clk) disable iff (!rst_n) est_trk_cpe_valid && cpe_burst);

  // The decision keeps pace with the MMSE product, and a burst erases every bin
  a_decision_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid == product_valid);

  // The decision's factor table is read inside its bins and point classes
  a_factor_bin_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      factor_read |-> factor_bin < 5'(NUM_DATA_BINS));

  a_factor_class_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      factor_read |-> factor_class < 2'(blx_eq_pkg::EQ_FACTOR_CLASSES));

  a_burst_erases_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      product_valid && product_burst |=> mmse_demap_erased);

  c_bin_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
      product_valid && !product_burst ##1 mmse_demap_erased);

  // One erasure report per job, after its last bin, and none for a lost job
  a_erase_report :
  assert property (@(posedge clk) disable iff (!rst_n) eq_stats_erase_valid == $past(
      mmse_demap_valid && mmse_demap_last && !mmse_demap_lost
  ));

  a_erase_report_bins :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_stats_erase_valid |-> eq_stats_erase_bins <= 5'(NUM_DATA_BINS) &&
      !(eq_stats_erase_burst && eq_stats_erase_bins != '0));

  // Channel tracking: each bin's record meets its own decision, the turn R of the decisions is known
  // when the write pass starts, antenna A's and B's passes never meet, and an enabled stream's channel
  // is written before the stream's next symbol reads it
  a_track_record_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid == track_record_valid);

  a_track_record_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> track_record_first == track_flag_first);

  a_track_turn_ready :
  assert property (@(posedge clk) disable iff (!rst_n) track_pass_first |-> track_turn_ready);

  a_track_passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(track_pass_a && track_pass_b));

  logic [NUM_STREAMS-1:0] track_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_pending <= '0;
    end else begin
      if (track_stream_write) track_pending[track_stream_write_index] <= 1'b0;
      if (fft_exp_valid && fft_exp_job.job.cfg.track_en && !fft_exp_job.lost) begin
        track_pending[track_read_stream] <= 1'b1;
      end
      // A lost job writes neither stream
      if (NUM_ANTENNAS == 2 && fft_exp_valid && fft_exp_job.lost) begin
        track_pending[{track_read_stream[STREAM_W-1:1], 1'b0}] <= 1'b0;
      end
    end
  end

  a_track_written_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_exp_valid |-> !track_pending[track_read_stream]);

  // A stream's words are written from its exponent and seeded bit on, and all of them before the
  // stream's next symbol reads the first
  logic [NUM_STREAMS-1:0] track_words_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_words_pending <= '0;
    end else begin
      if (track_stream_write) track_words_pending[track_stream_write_index] <= 1'b1;
      if (track_ram_write && track_ram_write_last) begin
        track_words_pending[track_ram_write_stream] <= 1'b0;
      end
    end
  end

  a_track_words_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_ram_read |-> !track_words_pending[track_ram_read_stream]);

  c_track_pass :
  cover property (@(posedge clk) disable iff (!rst_n) track_stream_write);

  // A lost job leaves the equalizer as a dropped symbol does. A link's state may be written only
  // once the exponent beat of its job's final pass has come without the lost bit, and until the
  // link's next job starts, and a stream's state until the stream's next symbol starts. Every write
  // of a job lands before that, as the rules above assert.
  logic [MAX_LINKS-1:0]   link_commit;
  logic [NUM_STREAMS-1:0] stream_commit;

  function automatic logic [LINK_W-1:0] link_of(input logic [STREAM_W-1:0] stream);
    return (NUM_ANTENNAS == 2) ? LINK_W'(stream >> 1) : LINK_W'(stream);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_commit   <= '0;
      stream_commit <= '0;
    end else if (fft_exp_valid) begin
      link_commit[fft_exp_job.job.link] <=
          (NUM_ANTENNAS == 1 || fft_exp_antenna) && !fft_exp_job.lost;
      stream_commit[track_read_stream] <= 1'b0;
      if ((NUM_ANTENNAS == 1 || fft_exp_antenna) && !fft_exp_job.lost) begin
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (link_of(STREAM_W'(s)) == fft_exp_job.job.link) stream_commit[s] <= 1'b1;
        end
      end
    end
  end

  a_lost_no_state_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_write |-> stream_commit[state_write_stream])
  else $error("stream %0d state written for a lost or unfinished job", state_write_stream);

  a_lost_no_step_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_store_write |-> link_commit[step_write_link])
  else $error("step of link %0d written for a lost job", step_write_link);

  a_lost_no_turn_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_write |-> link_commit[turn_write_link])
  else $error("turn registers of link %0d written for a lost or unfinished job", turn_write_link);

  a_lost_no_track_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_stream_write |-> stream_commit[track_stream_write_index])
  else $error("tracked stream %0d marked for a lost job", track_stream_write_index);

  a_lost_no_track_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_ram_write |-> stream_commit[track_ram_write_stream])
  else $error("tracked channel of stream %0d written for a lost job", track_ram_write_stream);

  a_lost_no_snr :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_stats_valid |-> link_commit[est_stats_link])
  else $error("pilot SNR of link %0d reported for a lost job", est_stats_link);

  // Register copies. Each copy is loaded with its original, so it must equal it, or the copy of
  // the same half, whenever a stage reads it.
  // Piece k of the products rr, ii, ri and ir holds half k / 2 of the mantissa and half k % 2 of
  // 1/X, whose real part feeds rr and ir
  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_implied_copies
    for (genvar p = 0; p < 4; p++) begin : g_product
      for (genvar k = 0; k < 4; k++) begin : g_piece
        a_implied_mant_copy :
        assert property (@(posedge clk) disable iff (!rst_n)
            implied_copy_valid |-> implied_mant_copies[a][p][k] == (BIN_W / 2)'(
            ((p % 2 == 0) ? implied_bin[a].mant_re : implied_bin[a].mant_im) >>
            (BIN_W / 2 * (k / 2))));

        a_implied_factor_copy :
        assert property (@(posedge clk) disable iff (!rst_n)
            implied_copy_valid |-> implied_factor_copies[a][p][k] ==
            implied_factor_copies[0][(p == 0 || p == 3) ? 0 : 1][k % 2]);
      end
    end
  end

  // Copy k of the turn holds half k / 2 of it, and copy k of a window-move constant half k % 2.
  // The sine products take the turn or its negative.
  localparam int HALF_STEP_W = blx_eq_pkg::EQ_STEP_W / 2;

  for (genvar k = 0; k < 4; k++) begin : g_read_copies
    a_read_turn_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_copy_valid |->
        read_turn_re_copies[k] == HALF_STEP_W'(read_turn_re >> (HALF_STEP_W * (k / 2))) &&
        read_turn_im_copies[k] == HALF_STEP_W'(read_turn_im >> (HALF_STEP_W * (k / 2))) &&
        read_sine_re_copies[k] == read_sine_re_copies[2 * (k / 2)] &&
        read_sine_im_copies[k] == read_sine_im_copies[2 * (k / 2)]);

    a_read_constant_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_copy_valid |-> read_cos_re_copies[k] == read_cos_re_copies[k % 2] &&
        read_cos_im_copies[k] == read_cos_re_copies[k % 2] &&
        read_sin_re_copies[k] == read_sin_re_copies[k % 2] &&
        read_sin_im_copies[k] == read_sin_re_copies[k % 2]);
  end

  a_read_sine_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_copy_valid |->
      ({read_sine_re_copies[2], read_sine_re_copies[0]} == read_turn_re ||
       {read_sine_re_copies[2], read_sine_re_copies[0]} == -read_turn_re) &&
      ({read_sine_im_copies[2], read_sine_im_copies[0]} == read_turn_im ||
       {read_sine_im_copies[2], read_sine_im_copies[0]} == -read_turn_im));

  a_decision_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_copy_valid |-> decision_csi_copies[1] == decision_csi_copies[0] &&
      decision_factor_copies[1] == decision_factor_copies[0]);

  a_mmse_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_copy_valid |-> mmse_num_re_copies[1] == mmse_num_re_copies[0] &&
      mmse_num_im_copies[1] == mmse_num_im_copies[0] &&
      mmse_recip_re_copies[1] == mmse_recip_re_copies[0] &&
      mmse_recip_im_copies == mmse_recip_re_copies);

  // Pilot turn: every pilot has its own copies of the link's step and of the direction, and its
  // sine terms hold the step or its ones' complement. Each of the four copies of a turned component
  // holds the same value, and the stored pilots have a second copy for the sine products.
  for (genvar p = 0; p < NUM_PILOTS; p++) begin : g_turn_copies
    a_turn_step_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        turn_step_copy_valid |-> turn_step_re_copies[p] == turn_step_re &&
        turn_step_im_copies[p] == turn_step_im && turn_down_copies[p] == turn_down);

    a_turn_sine_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        turn_step_copy_valid |->
        turn_sine_re_copies[p] == (turn_down ? ~turn_step_re : turn_step_re) &&
        turn_sine_im_copies[p] == (turn_down ? turn_step_im : ~turn_step_im));

    for (genvar k = 0; k < 2; k++) begin : g_part
      a_turn_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          turn_copy_valid |-> turn_re_cos_copies[p][k] == turn_re_cos_copies[p][0] &&
          turn_im_cos_copies[p][k] == turn_re_cos_copies[p][0] &&
          turn_re_sin_copies[p][k] == turn_re_sin_copies[p][0] &&
          turn_im_sin_copies[p][k] == turn_re_sin_copies[p][0]);
    end
  end

  a_turn_pilot_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn_copy_valid |-> turn_pilot_copy == turn_pilot);

endmodule
`endif
