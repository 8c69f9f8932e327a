// Per-symbol estimation of one antenna symbol. When the exponent beat names the job, the stream's
// state and the link's common phase step are read, and while the capture closes the symbol the
// stored pilots and LS values are turned, the noise estimate is updated and the symbol is judged
// for a burst. The stream's new state is then written back, or for a burst symbol the state it read
// with its turned LS values and its burst run, and nothing for a lost job. The pilot mantissas, the
// noise reciprocal and the symbol context go to the bin path and the CPE.
module blx_eq_prep
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_clear_valid,
    input logic [LINK_W-1:0] init_clear_index,

    input logic         fft_exp_valid,
    input logic         fft_exp_antenna,
    input blx_fft_job_t fft_exp_job,

    output logic         [LINK_W-1:0] prep_step_link,
    input  blx_eq_step_t              step_prep_state,

    // The capture hands over at a fixed time after the exponent beat, which the checker asserts, and
    // the job and antenna also come with the exponent beat
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            cap_prep_valid,
    input blx_eq_capture_t cap_prep_symbol,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                         prep_bin_pilot_valid,
    output blx_eq_pm_t  [NUM_PILOTS-1:0] prep_bin_pilot,
    output blx_eq_pm_t  [NUM_PILOTS-1:0] prep_bin_pilot_im,
    output blx_eq_sym_t                  prep_bin_symbol,
    output logic        [EQ_RECIP_W-1:0] prep_bin_recip_im,
    output logic        [ EQ_PEXP_W-1:0] prep_track_exp,

    output logic                            prep_cpe_valid,
    output blx_eq_ls_t     [NUM_PILOTS-1:0] prep_cpe_ls,
    output blx_eq_ref_t    [NUM_PILOTS-1:0] prep_cpe_ref,
    output logic           [EQ_RECIP_W-1:0] prep_cpe_recip,
    output logic           [ EQ_LEAD_W-1:0] prep_cpe_lead,
    output logic                            prep_cpe_antenna,
    output blx_eq_job_id_t                  prep_cpe_job
);

  localparam int NULL_SUM_SHIFT = $clog2(NUM_NULLS);
  localparam int FRAC_ALIGN = NULL_SUM_SHIFT + EQ_FRAC;

  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) return {link[LINK_W-2:0], antenna};
    return link;
  endfunction

  // Cycles since the exponent beat: valid_pipe[k] is high k + 1 cycles after it. A register named
  // _eN holds its value from cycle N on.
  logic [EQ_PREP_PIPE_W-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[EQ_PREP_PIPE_W-2:0], fft_exp_valid};
    end
  end

  // Job of the symbol
  /* verilator lint_off UNUSEDSIGNAL */
  blx_fft_job_t job_e1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         antenna_e1;

  // The valid bit of the step is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  blx_eq_step_t link_step_e1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prep_step_link = fft_exp_job.job.link;

  always_ff @(posedge clk) begin
    if (fft_exp_valid) begin
      job_e1       <= fft_exp_job;
      antenna_e1   <= fft_exp_antenna;
      link_step_e1 <= step_prep_state;
    end
  end

  // A job follows its predecessor when no symbol of the hop went missing in between, and only then is
  // the step of the link's last job the turn to expect since the stored pilots.
  logic first_e1;
  logic move_e1;
  logic follows_e1;
  logic usable_e1;

  assign first_e1 = job_e1.job.first_of_hop;
  assign move_e1 = !first_e1 && (job_e1.shift_step != 2'sd0);
  assign follows_e1 = !first_e1 && !link_step_e1.burst &&
      (job_e1.job.symbol == link_step_e1.symbol + 1'b1);
  assign usable_e1 = follows_e1 && link_step_e1.steady;

  // Stream state
  localparam int STATE_W = $bits(blx_eq_state_t);

  logic                           state_write;
  logic          [  STREAM_W-1:0] state_write_index;
  blx_eq_state_t                  state_write_data;
  logic                           state_ram_write;
  logic          [  STREAM_W-1:0] state_ram_write_index;
  blx_eq_state_t                  state_ram_write_data;
  blx_eq_state_t                  state_read;
  blx_eq_state_t                  state_e3;
  // The stored pilots in a second copy for the products with the sine terms of the turn
  (* keep *)blx_eq_ref_t   [NUM_PILOTS-1:0] pilot_sin_e3;
  logic          [  STREAM_W-1:0] stream_e1;

  assign stream_e1             = stream_of(job_e1.job.link, antenna_e1);

  // The context clear owns the write port while it runs, and no symbol arrives then
  assign state_ram_write       = init_clear_valid || state_write;
  assign state_ram_write_index = init_clear_valid ? init_clear_index : state_write_index;
  assign state_ram_write_data  = init_clear_valid ? '0 : state_write_data;

  blx_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_ram_write),
      .wr_addr(state_ram_write_index),
      .wr_data(state_ram_write_data),
      .rd_en  (valid_pipe[0]),
      .rd_addr(stream_e1),
      .rd_data(state_read)
  );

  // The read data arrives late in the cycle, so it only goes to a register
  logic [STREAM_W-1:0] stream_e2;
  logic                first_e2;
  logic                move_e2;
  logic                move_down_e2;
  logic                usable_e2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      stream_e2    <= stream_e1;
      first_e2     <= first_e1;
      move_e2      <= move_e1;
      move_down_e2 <= job_e1.shift_step[1];
      usable_e2    <= usable_e1;
    end
    if (valid_pipe[1]) begin
      state_e3     <= state_read;
      pilot_sin_e3 <= state_read.pilot;
    end
  end

  // Turn of the stored pilots and the previous LS values
  blx_eq_ref_t [NUM_PILOTS-1:0] ref_aligned_e6;
  blx_eq_ref_t [NUM_PILOTS-1:0] previous_aligned_e6;

  blx_eq_turn u_turn (
      .clk                     (clk),
      .fft_exp_valid           (fft_exp_valid),
      .fft_turn_down           (fft_exp_job.shift_step[1]),
      .step_turn_re            (step_prep_state.re),
      .step_turn_im            (step_prep_state.im),
      .prep_turn_pipe          (valid_pipe),
      .prep_turn_step_re_e1    (link_step_e1.re),
      .prep_turn_step_im_e1    (link_step_e1.im),
      .prep_turn_move_e2       (move_e2),
      .prep_turn_down_e2       (move_down_e2),
      .prep_turn_pilot_e3      (state_e3.pilot),
      .prep_turn_pilot_sin_e3  (pilot_sin_e3),
      .prep_turn_previous_e3   (state_e3.previous),
      .prep_turn_seeded_e3     (state_e3.seeded),
      .turn_smooth_reference_e6(ref_aligned_e6),
      .turn_prep_previous_e6   (previous_aligned_e6)
  );

  // Burst judgement, known from cycle 6 on. Its strobe is only watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic burst_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic burst_stream_e6;
  logic level_e6;
  logic burst_job_e6;
  logic blind_job_e6;

  blx_eq_burst u_burst (
      .clk               (clk),
      .rst_n             (rst_n),
      .prep_burst_valid  (valid_pipe[2]),
      .prep_burst_enable (job_e1.job.cfg.erase_en),
      .prep_burst_shift  (job_e1.job.cfg.erase_burst_shift),
      .prep_burst_antenna(antenna_e1),
      .prep_burst_first  (first_e2),
      .prep_burst_seeded (state_e3.seeded),
      .prep_burst_noise  (state_e3.noise),
      .prep_burst_count  (state_e3.count),
      .prep_burst_run    (state_e3.run),
      .prep_burst_carried(state_e3.carried),
      .cap_burst_valid   (valid_pipe[3]),
      .cap_burst_null    (cap_prep_symbol.noise_sum),
      .burst_prep_valid  (burst_valid),
      .burst_prep_stream (burst_stream_e6),
      .burst_prep_level  (level_e6),
      .burst_prep_job    (burst_job_e6),
      .burst_prep_blind  (blind_job_e6)
  );

  // Noise estimate and its reciprocal
  logic [  EQ_COUNT_W-1:0] count_e4;
  logic [EQ_CARRIED_W-1:0] carried_e4;
  logic [  EQ_NOISE_W-1:0] noise_e7;
  logic                    recip_valid;
  logic [  EQ_RECIP_W-1:0] recip_value;
  logic [   EQ_LEAD_W-1:0] recip_lead;

  blx_eq_noise u_noise (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .prep_noise_pipe       (valid_pipe),
      .prep_noise_first_e2   (first_e2),
      .prep_noise_stored_e3  (state_e3.noise),
      .prep_noise_count_e3   (state_e3.count),
      .cap_noise_sum         (cap_prep_symbol.noise_sum),
      .burst_noise_level_e6  (level_e6),
      .noise_prep_count_e4   (count_e4),
      .noise_prep_carried_e4 (carried_e4),
      .noise_prep_value_e7   (noise_e7),
      .noise_prep_recip_valid(recip_valid),
      .noise_prep_recip      (recip_value),
      .noise_prep_lead       (recip_lead)
  );

  // Smoothing, which gives the stream's new pilots, and their mantissas for the bin path
  logic                         smooth_on;
  logic        [           2:0] smooth_shift;
  blx_eq_ref_t [NUM_PILOTS-1:0] pilot_e8;
  logic        [ EQ_PEXP_W-1:0] pilot_exp_e10;
  logic        [ EQ_PEXP_W-1:0] pilot_exp_e9;

  assign smooth_on    = !first_e2 && usable_e2 && job_e1.job.cfg.smooth_en;
  assign smooth_shift = job_e1.job.cfg.smooth_shift;

  blx_eq_smooth u_smooth (
      .clk                     (clk),
      .prep_smooth_pipe        (valid_pipe),
      .prep_smooth_on          (smooth_on),
      .prep_smooth_shift       (smooth_shift),
      .turn_smooth_reference_e6(ref_aligned_e6),
      .cap_smooth_ls           (cap_prep_symbol.ls),
      .smooth_prep_pilot_e8    (pilot_e8),
      .smooth_prep_exp_e10     (pilot_exp_e10),
      .smooth_track_exp_e9     (pilot_exp_e9),
      .smooth_bin_pilot        (prep_bin_pilot),
      .smooth_bin_pilot_im     (prep_bin_pilot_im)
  );

  assign prep_bin_pilot_valid = valid_pipe[8];
  assign prep_track_exp       = pilot_exp_e9;

  // The turned LS values fit 19 bits, as the specification shows, so the top bit is dropped
  blx_eq_ls_t [NUM_PILOTS-1:0] previous_kept;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      previous_kept[p].re = EQ_LS_W'(previous_aligned_e6[p].re);
      previous_kept[p].im = EQ_LS_W'(previous_aligned_e6[p].im);
    end
  end

  // The lost bit comes with the exponent beat of the job's final pass, so in the diversity build
  // antenna A's write waits for antenna B's exponent beat and is made in B's cycle 1. The registers
  // it reads still hold antenna A's values then, because B loads the first of them (the stream) at
  // the end of that cycle.
  logic final_e1;
  logic write_held;
  logic write_now;
  logic write_later;

  assign final_e1    = (NUM_ANTENNAS == 1) || antenna_e1;
  assign write_now   = valid_pipe[7] && final_e1;
  assign write_later = valid_pipe[0] && write_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_held <= 1'b0;
    else if (valid_pipe[7] && !final_e1) write_held <= 1'b1;
    else if (valid_pipe[0]) write_held <= 1'b0;
  end

  assign state_write       = (write_now || write_later) && !job_e1.lost;
  assign state_write_index = stream_e2;

  always_comb begin
    if (burst_stream_e6) begin
      state_write_data          = state_e3;
      state_write_data.previous = previous_kept;
      state_write_data.run      = state_e3.run + 1'b1;
      state_write_data.seeded   = state_e3.seeded && !first_e2;
    end else begin
      state_write_data.noise    = noise_e7;
      state_write_data.count    = level_e6 ? EQ_COUNT_W'(1) : count_e4;
      state_write_data.pilot    = pilot_e8;
      state_write_data.previous = cap_prep_symbol.ls;
      state_write_data.run      = '0;
      state_write_data.seeded   = 1'b1;
      state_write_data.carried  = (first_e2 || level_e6) ? carried_e4 : state_e3.carried;
    end
  end

  // Symbol context for the bin path, two cycles after the reciprocal is out, which is when the
  // bins meet it behind the blend of the tracked channel
  // c = c_int 2^(2 eP + 3 - lead), u = u_int 2^(eP + E + 3 - lead), both taken to 12 fraction bits.
  logic signed [EQ_SHIFT_W-1:0] c_shift;
  logic signed [EQ_SHIFT_W-1:0] u_shift;

  assign c_shift = EQ_SHIFT_W'(2 * pilot_exp_e10) - EQ_SHIFT_W'(recip_lead) +
                   EQ_SHIFT_W'(FRAC_ALIGN);
  assign u_shift = EQ_SHIFT_W'(pilot_exp_e10) + EQ_SHIFT_W'(cap_prep_symbol.bin_exp) -
                   EQ_SHIFT_W'(recip_lead) + EQ_SHIFT_W'(FRAC_ALIGN);

  // The products of Im H and the CPE read their own copies of the reciprocal
  (* keep *)logic [EQ_RECIP_W-1:0] recip_im_copy;
  (* keep *)logic [EQ_RECIP_W-1:0] recip_cpe_copy;
  blx_eq_sym_t                     bin_symbol_next;
  logic        [EQ_RECIP_W-1:0]    recip_im_next;
  logic        [             1:0]  bin_context_pipe;

  assign prep_bin_recip_im = recip_im_copy;
  assign prep_cpe_recip    = recip_cpe_copy;

  // Bin test settings of the symbol: none while the estimate rests on one symbol
  blx_eq_erase_t symbol_erase;

  assign symbol_erase = '{
          test: '{
              mod16: job_e1.job.cfg.mod16,
              enable: job_e1.job.cfg.erase_en && !level_e6 && (count_e4 != EQ_COUNT_W'(1)),
              shift: job_e1.job.cfg.erase_bin_shift
          },
          burst: burst_job_e6
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bin_context_pipe <= '0;
    else bin_context_pipe <= {bin_context_pipe[0], recip_valid};
  end

  always_ff @(posedge clk) begin
    if (bin_context_pipe[1]) begin
      prep_bin_symbol <= bin_symbol_next;
      recip_im_copy   <= recip_im_next;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      bin_symbol_next.erase <= symbol_erase;
      bin_symbol_next.recip <= recip_value;
      recip_im_next <= recip_value;
      bin_symbol_next.c_shift <= c_shift;
      bin_symbol_next.u_shift <= u_shift;
      bin_symbol_next.antenna <= antenna_e1;
      bin_symbol_next.hdr <= '{
          link: job_e1.job.link,
          epoch: job_e1.job.epoch,
          hop: job_e1.job.hop,
          symbol: job_e1.job.symbol,
          mod16: job_e1.job.cfg.mod16,
          acq_miss: job_e1.job.acq_miss,
          lost: job_e1.lost
      };
    end
  end

  // The CPE starts a cycle before the reciprocal is out and takes the LS values and their reference as
  // they are held here until the next symbol. It needs the reciprocal only once the pilot power is
  // summed.
  assign prep_cpe_valid = valid_pipe[11];
  assign prep_cpe_ls    = cap_prep_symbol.ls;
  assign prep_cpe_ref   = previous_aligned_e6;

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      recip_cpe_copy <= recip_value;
      prep_cpe_lead <= recip_lead;
      prep_cpe_antenna <= antenna_e1;
      prep_cpe_job <= '{
          link: job_e1.job.link,
          epoch: job_e1.job.epoch,
          hop: job_e1.job.hop,
          symbol: job_e1.job.symbol,
          first_of_hop: first_e1,
          follows: follows_e1,
          burst: burst_job_e6,
          blind: blind_job_e6,
          lost: job_e1.lost
      };
    end
  end

endmodule
