// Decision-directed channel tracking of the equalizer. Each stream keeps a channel per data bin in a
// RAM, which the read side turns to the current symbol for the bin path's blend and the update side
// moves towards the channel that each symbol's decisions imply. Between the two, each bin's mantissa
// and the base of its update wait in a fixed delay for the bin's combined decision, and in the
// diversity build antenna A's bins wait for antenna B's as the combiner's terms do.
module blx_eq_track
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                     fft_exp_valid,
    input logic                     fft_exp_antenna,
    input logic         [EXP_W-1:0] fft_exp,
    input blx_fft_job_t             fft_exp_job,
    input logic                     fft_data_valid,
    // The bin number is known from the order of the beats
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_bin_t                 fft_data_bin,
    /* verilator lint_on UNUSEDSIGNAL */

    input blx_eq_step_t                 est_track_step,
    input logic         [EQ_PEXP_W-1:0] est_track_exp,
    input blx_eq_track_t                bin_track_channel,

    output blx_eq_track_t track_bin_turned,
    output logic          track_bin_blend,

    input logic comb_track_valid,
    input logic comb_track_first,
    input logic comb_track_last,
    input logic comb_track_burst,

    input logic          dec_track_valid,
    input logic          dec_track_over,
    input blx_eq_point_t dec_track_point
);

  localparam int INDEX_W = $clog2(NUM_DATA_BINS);
  // The read side hands each bin over 13 cycles after its data beat, and its decision comes 17
  // cycles later in the single build and 20 cycles after antenna B's in the diversity build
  localparam int READ_LAG = 13;
  localparam int RECORD_DELAY = (NUM_ANTENNAS == 2) ? 20 : 17;
  localparam int DECISION_LATENCY = 8;

  // Per-stream exponent of the stored channel and its seeded bit
  logic [ STREAM_W-1:0] read_stream;
  logic                 seeded          [NUM_STREAMS];
  logic [EQ_PEXP_W-1:0] state_exp       [NUM_STREAMS];
  logic                 stream_write_valid;
  logic [ STREAM_W-1:0] stream_write_index;
  logic                 stream_write_seeded;
  logic [EQ_PEXP_W-1:0] stream_write_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        seeded[s]    <= 1'b0;
        state_exp[s] <= '0;
      end
    end else if (stream_write_valid) begin
      seeded[stream_write_index]    <= stream_write_seeded;
      state_exp[stream_write_index] <= stream_write_exp;
    end
  end

  // Tracked channel of every stream's data bins
  logic                       ram_read_valid;
  logic [EQ_TRACK_ADDR_W-1:0] ram_read_addr;
  blx_eq_track_t              ram_read_data;
  logic                       ram_write_valid;
  logic [EQ_TRACK_ADDR_W-1:0] ram_write_addr;
  blx_eq_track_t              ram_write_data;

  // The addresses never pass the last word once reset has run. The enables also check them, so the
  // flops' power-up values cannot reach the wrapper with an address past the RAM before reset, which
  // the RAM checker asserts from time zero.
  logic ram_write_enable;
  logic ram_read_enable;

  assign ram_write_enable = ram_write_valid &&
      (ram_write_addr < EQ_TRACK_ADDR_W'(EQ_TRACK_WORDS));
  assign ram_read_enable = ram_read_valid && (ram_read_addr < EQ_TRACK_ADDR_W'(EQ_TRACK_WORDS));

  blx_ram_1r1w #(
      .DEPTH(EQ_TRACK_WORDS),
      .WIDTH($bits(blx_eq_track_t))
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (ram_write_enable),
      .wr_addr(ram_write_addr),
      .wr_data(ram_write_data),
      .rd_en  (ram_read_enable),
      .rd_addr(ram_read_addr),
      .rd_data(ram_read_data)
  );

  logic                                     read_bin_valid;
  // The single build has one antenna
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     read_bin_antenna;
  /* verilator lint_on UNUSEDSIGNAL */
  blx_eq_track_job_t                        read_bin_job;
  logic              [     EQ_PEXP_W-1:0]   read_bin_pilot_exp;
  logic              [EQ_TRACK_DROP_W-1:0]  read_bin_drop;

  blx_eq_track_read #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .fft_exp_valid     (fft_exp_valid),
      .fft_exp_antenna   (fft_exp_antenna),
      .fft_exp           (fft_exp),
      .fft_exp_job       (fft_exp_job),
      .fft_data_valid    (fft_data_valid),
      .est_track_step    (est_track_step),
      .est_track_exp     (est_track_exp),
      .read_stream       (read_stream),
      .stream_read_seeded(seeded[read_stream]),
      .stream_read_exp   (state_exp[read_stream]),
      .ram_read_valid    (ram_read_valid),
      .ram_read_addr     (ram_read_addr),
      .ram_read_data     (ram_read_data),
      .track_bin_turned  (track_bin_turned),
      .track_bin_blend   (track_bin_blend),
      .read_bin_valid    (read_bin_valid),
      .read_bin_antenna  (read_bin_antenna),
      .read_bin_job      (read_bin_job),
      .read_bin_pilot_exp(read_bin_pilot_exp),
      .read_bin_drop     (read_bin_drop)
  );

  // Mantissas until the read side hands the bin over
  logic [READ_LAG-1:0] mant_valid;
  logic signed [BIN_W-1:0] mant_re[READ_LAG];
  logic signed [BIN_W-1:0] mant_im[READ_LAG];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mant_valid <= '0;
    else mant_valid <= {mant_valid[READ_LAG-2:0], fft_data_valid};
  end

  always_ff @(posedge clk) begin
    if (fft_data_valid) begin
      mant_re[0] <= fft_data_bin.re;
      mant_im[0] <= fft_data_bin.im;
    end
    for (int k = 1; k < READ_LAG; k++) begin
      if (mant_valid[k-1]) begin
        mant_re[k] <= mant_re[k-1];
        mant_im[k] <= mant_im[k-1];
      end
    end
  end

  // The bin as the update takes it: the turned channel when the state is valid for the job, and
  // otherwise the pilot channel, which restarts the state
  blx_eq_track_bin_t read_bin;

  assign read_bin = '{
          mant_re: mant_re[READ_LAG-1],
          mant_im: mant_im[READ_LAG-1],
          base: read_bin_job.state_valid ? track_bin_turned : bin_track_channel,
          pilot_exp: read_bin_pilot_exp,
          drop: read_bin_drop
      };

  // Records of the job's bins until their decisions
  logic                                 record_in_valid;
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0] record_in_bin;
  logic                                 record_valid[1:RECORD_DELAY];
  blx_eq_track_job_t                    record_job  [1:RECORD_DELAY];
  blx_eq_track_bin_t [NUM_ANTENNAS-1:0] record_bin  [1:RECORD_DELAY];

  if (NUM_ANTENNAS == 2) begin : g_hold
    // Antenna A's bins, held until antenna B's arrive
    blx_eq_track_bin_t held[NUM_DATA_BINS];

    // The index never passes 19. The guard only bounds the read for synthesis.
    function automatic logic [INDEX_W-1:0] in_table(input logic [INDEX_W-1:0] value);
      return (value < INDEX_W'(NUM_DATA_BINS)) ? value : '0;
    endfunction

    always_ff @(posedge clk) begin
      if (read_bin_valid && !read_bin_antenna) held[in_table(read_bin_job.index)] <= read_bin;
    end

    assign record_in_valid = read_bin_valid && read_bin_antenna;
    assign record_in_bin   = {read_bin, held[in_table(read_bin_job.index)]};
  end else begin : g_direct
    assign record_in_valid = read_bin_valid;
    assign record_in_bin   = read_bin;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= RECORD_DELAY; k++) record_valid[k] <= 1'b0;
    end else begin
      record_valid[1] <= record_in_valid;
      for (int k = 2; k <= RECORD_DELAY; k++) record_valid[k] <= record_valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (record_in_valid) begin
      record_job[1] <= read_bin_job;
      record_bin[1] <= record_in_bin;
    end
    for (int k = 2; k <= RECORD_DELAY; k++) begin
      if (record_valid[k-1]) begin
        record_job[k] <= record_job[k-1];
        record_bin[k] <= record_bin[k-1];
      end
    end
  end

  // Bin flags and the job's burst verdict, beside the decision unit
  logic [DECISION_LATENCY-1:0] flag_valid;
  logic                        flag_first[DECISION_LATENCY];
  logic                        flag_last [DECISION_LATENCY];
  logic                        flag_burst[DECISION_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flag_valid <= '0;
    else flag_valid <= {flag_valid[DECISION_LATENCY-2:0], comb_track_valid};
  end

  always_ff @(posedge clk) begin
    if (comb_track_valid) begin
      flag_first[0] <= comb_track_first;
      flag_last[0]  <= comb_track_last;
      flag_burst[0] <= comb_track_burst;
    end
    for (int k = 1; k < DECISION_LATENCY; k++) begin
      if (flag_valid[k-1]) begin
        flag_first[k] <= flag_first[k-1];
        flag_last[k]  <= flag_last[k-1];
        flag_burst[k] <= flag_burst[k-1];
      end
    end
  end

  // The record's alignment with its decision is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic record_out_valid;
  logic record_out_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record_out_valid = record_valid[RECORD_DELAY];
  assign record_out_first = record_job[RECORD_DELAY].index == '0;

  blx_eq_track_update #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_update (
      .clk                (clk),
      .rst_n              (rst_n),
      .dec_track_valid    (dec_track_valid),
      .dec_track_first    (flag_first[DECISION_LATENCY-1]),
      .dec_track_last     (flag_last[DECISION_LATENCY-1]),
      .dec_track_burst    (flag_burst[DECISION_LATENCY-1]),
      .dec_track_over     (dec_track_over),
      .dec_track_point    (dec_track_point),
      .record_track_job   (record_job[RECORD_DELAY]),
      .record_track_bin   (record_bin[RECORD_DELAY]),
      .ram_write_valid    (ram_write_valid),
      .ram_write_addr     (ram_write_addr),
      .ram_write_data     (ram_write_data),
      .stream_write_valid (stream_write_valid),
      .stream_write_index (stream_write_index),
      .stream_write_seeded(stream_write_seeded),
      .stream_write_exp   (stream_write_exp)
  );

endmodule
