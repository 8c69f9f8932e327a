// Read side of decision-directed channel tracking. At the exponent beat the link's turn registers and
// its last common phase step predict the turn from the last symbol to this one, which a table makes a
// unit phasor. Each data bin then reads its stream's tracked channel from the RAM, brings it to the
// symbol's pilot exponent, known from cycle 9, and turns it by the predicted turn and any window
// move, so that the bin path can blend it 13 cycles after the data beat. In the diversity build antenna A predicts the turn and
// antenna B reuses it.
module blx_eq_track_read
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                     fft_exp_valid,
    input logic                     fft_exp_antenna,
    input logic         [EXP_W-1:0] fft_exp,
    // The window start and the frequency are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_fft_job_t             fft_exp_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     fft_data_valid,

    // Only the step's valid bit, angle, symbol index and burst verdict are used
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_eq_step_t                 est_track_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [EQ_PEXP_W-1:0] est_track_exp,

    output logic [ STREAM_W-1:0] read_stream,
    input  logic                 stream_read_seeded,
    input  logic [EQ_PEXP_W-1:0] stream_read_exp,

    output logic                       ram_read_valid,
    output logic [EQ_TRACK_ADDR_W-1:0] ram_read_addr,
    input  blx_eq_track_t              ram_read_data,

    output blx_eq_track_t track_bin_turned,
    output logic          track_bin_blend,

    output logic                                 read_bin_valid,
    output logic                                 read_bin_antenna,
    output blx_eq_track_job_t                    read_bin_job,
    output logic              [     EQ_PEXP_W-1:0] read_bin_pilot_exp,
    output logic              [EQ_TRACK_DROP_W-1:0] read_bin_drop
);

  localparam int LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int LINK_INDEX_W = $clog2(LINKS);
  localparam int INDEX_W = $clog2(NUM_DATA_BINS);
  localparam int BEATS = 13;
  localparam int LAGS = 13;
  localparam int TURN_W = EQ_STEP_W + 1;
  localparam int DROP_BASE = EQ_COEF_FRAC;
  // Rounding of the step's angle to the table, 2^7 for the angle and 2^13 for the table index
  localparam logic [PHASE_W-1:0] INDEX_ROUND = PHASE_W'(128 + 8192);
  localparam logic signed [EQ_STEP_W-1:0] UNIT = EQ_STEP_W'(1 <<< EQ_STEP_FRAC);

  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) return {link[LINK_W-2:0], antenna};
    return link;
  endfunction

  // Cycles since the exponent beat: beat[k] is high k + 1 cycles after it. A register named _cN is
  // loaded at the end of cycle N and holds the symbol's value until the next symbol loads it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEATS-1:0] beat;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat <= '0;
    else beat <= {beat[BEATS-2:0], fft_exp_valid};
  end

  // Turn registers of each link, written by the job's final pass once its lost bit is known. In the
  // diversity build antenna B reads the registers as antenna A found them and forms the same values.
  logic [PHASE_W-1:0] last_phase  [LINKS];
  logic [PHASE_W-1:0] last_inc    [LINKS];
  logic [PHASE_W-1:0] last_advance[LINKS];

  // Job of the symbol
  logic [LINK_INDEX_W-1:0] link_index;
  logic [      LINK_W-1:0] link_c0;
  logic [LINK_INDEX_W-1:0] link_index_c0;
  logic [    SYMBOL_W-1:0] symbol_c0;
  logic                    first_c0;
  logic                    antenna_c0;
  logic                    lead_c0;
  logic                    final_c0;
  logic                    lost_c0;
  logic                    enable_c0;
  logic [TRACK_SHIFT_W-1:0] shift_c0;
  logic                    mod16_c0;
  logic                    later_c0;
  logic                    earlier_c0;
  logic [     PHASE_W-1:0] phase_c0;
  logic [     PHASE_W-1:0] inc_c0;
  logic [       EXP_W-1:0] bin_exp_c0;
  logic [ STREAM_W-1:0]    stream_c0;
  logic                    seeded_c0;
  logic [EQ_PEXP_W-1:0]    state_exp_c0;
  // Only the step's valid bit, angle, symbol index and burst verdict are used
  /* verilator lint_off UNUSEDSIGNAL */
  blx_eq_step_t            step_c0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     PHASE_W-1:0] phase_last_c0;
  logic [     PHASE_W-1:0] inc_last_c0;
  logic [     PHASE_W-1:0] advance_last_c0;

  assign link_index  = fft_exp_job.job.link[LINK_INDEX_W-1:0];
  assign read_stream = stream_of(fft_exp_job.job.link, fft_exp_antenna);

  always_ff @(posedge clk) begin
    if (fft_exp_valid) begin
      link_c0         <= fft_exp_job.job.link;
      link_index_c0   <= link_index;
      symbol_c0       <= fft_exp_job.job.symbol;
      first_c0        <= fft_exp_job.job.first_of_hop;
      antenna_c0      <= fft_exp_antenna;
      lead_c0         <= (NUM_ANTENNAS == 1) || !fft_exp_antenna;
      final_c0        <= (NUM_ANTENNAS == 1) || fft_exp_antenna;
      lost_c0         <= fft_exp_job.lost;
      enable_c0       <= fft_exp_job.job.cfg.track_en;
      shift_c0        <= fft_exp_job.job.cfg.track_shift;
      mod16_c0        <= fft_exp_job.job.cfg.mod16;
      later_c0        <= fft_exp_job.shift_step == 2'b01;
      earlier_c0      <= fft_exp_job.shift_step == 2'b11;
      phase_c0        <= fft_exp_job.nco_phase;
      inc_c0          <= fft_exp_job.nco_inc;
      bin_exp_c0      <= fft_exp;
      stream_c0       <= read_stream;
      seeded_c0       <= stream_read_seeded;
      state_exp_c0    <= stream_read_exp;
      step_c0         <= est_track_step;
      phase_last_c0   <= last_phase[link_index];
      inc_last_c0     <= last_inc[link_index];
      advance_last_c0 <= last_advance[link_index];
    end
  end

  // Predicted turn 1: the job's place in its chain, the NCO's advance since the last job and 40
  // times both increments
  logic               follows;
  logic               state_valid_c1;
  logic               usable_c1;
  logic [PHASE_W-1:0] advance_c1;
  logic [PHASE_W-1:0] span_last_c1;
  logic [PHASE_W-1:0] span_c1;

  assign follows = !first_c0 && !step_c0.burst && (symbol_c0 == step_c0.symbol + 1'b1);

  always_ff @(posedge clk) begin
    if (beat[0]) begin
      state_valid_c1 <= enable_c0 && seeded_c0 && follows;
      usable_c1      <= follows && step_c0.valid;
      advance_c1     <= phase_c0 - phase_last_c0;
      span_last_c1   <= (inc_last_c0 << 5) + (inc_last_c0 << 3);
      span_c1        <= (inc_c0 << 5) + (inc_c0 << 3);
    end
  end

  // Predicted turn 2: the distance of 39, 40 or 41 samples times both increments
  logic [PHASE_W-1:0] distance_last_c2;
  logic [PHASE_W-1:0] distance_c2;

  always_ff @(posedge clk) begin
    if (beat[1]) begin
      distance_last_c2 <= later_c0 ? span_last_c1 + inc_last_c0 :
          earlier_c0 ? span_last_c1 - inc_last_c0 : span_last_c1;
      distance_c2 <= later_c0 ? span_c1 + inc_c0 : earlier_c0 ? span_c1 - inc_c0 : span_c1;
    end
  end

  // Predicted turn 3: the advance corrected by the old increment, and the link's new turn registers
  logic [PHASE_W-1:0] corrected_c3;
  logic [PHASE_W-1:0] advance_next;

  assign advance_next = advance_c1 - distance_c2;

  always_ff @(posedge clk) begin
    if (beat[2]) corrected_c3 <= advance_c1 - distance_last_c2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        last_phase[l]   <= '0;
        last_inc[l]     <= '0;
        last_advance[l] <= '0;
      end
    end else if (beat[2] && final_c0 && !lost_c0) begin
      last_phase[link_index_c0]   <= phase_c0;
      last_inc[link_index_c0]     <= inc_c0;
      last_advance[link_index_c0] <= advance_next;
    end
  end

  // Predicted turn 4: what the phase loop changed since the last step, in 2^-24 turns
  logic [PHASE_W-1:0] correction_c4;

  always_ff @(posedge clk) begin
    if (beat[3]) correction_c4 <= advance_last_c0 - corrected_c3;
  end

  // Predicted turn 5: table index of the step's angle plus the correction, both rounded
  logic [EQ_TURN_INDEX_W-1:0] turn_index_c5;
  // Only the table index is kept of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        PHASE_W-1:0] angle_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign angle_sum = {step_c0.angle, 8'd0} + correction_c4 + INDEX_ROUND;

  always_ff @(posedge clk) begin
    if (beat[4]) turn_index_c5 <= angle_sum[PHASE_W-1-:EQ_TURN_INDEX_W];
  end

  // Predicted turn 6: the unit phasor, or no turn when the job does not follow a measured step. It is
  // held until the symbol's last bin has formed its turn. Each piece of each product of the window
  // move reads its own copy of the half of the turn it takes, and the sine products take the turn
  // with the sign of the move's direction, because an earlier window turns bin k by the conjugate
  // of the constant.
  localparam int QUARTER_TURN = (1 << EQ_TURN_INDEX_W) / 4;
  localparam int MOVE_PIECES = 4;
  localparam int MOVE_LOW_W = EQ_STEP_W / 2;
  localparam int COEF_LOW_W = EQ_COEF_W / 2;

  // Half of a turn or a constant: the signed high half for part 1, the low half for part 0
  function automatic logic [MOVE_LOW_W-1:0] turn_half(input logic [EQ_STEP_W-1:0] value,
                                                      input int part);
    return (part == 1) ? value[EQ_STEP_W-1:MOVE_LOW_W] : value[MOVE_LOW_W-1:0];
  endfunction

  function automatic logic [COEF_LOW_W-1:0] coef_half(input logic [EQ_COEF_W-1:0] value,
                                                      input int part);
    return (part == 1) ? value[EQ_COEF_W-1:COEF_LOW_W] : value[COEF_LOW_W-1:0];
  endfunction

  logic signed [EQ_STEP_W-1:0]                           turn_re_c6;
  logic signed [EQ_STEP_W-1:0]                           turn_im_c6;
  logic signed [EQ_STEP_W-1:0]                           turn_table_re;
  logic signed [EQ_STEP_W-1:0]                           turn_table_im;
  logic        [EQ_TURN_INDEX_W-1:0]                     sine_index_c5;
  (* keep *)logic        [MOVE_PIECES-1:0][MOVE_LOW_W-1:0] turn_re_cos_c6;
  (* keep *)logic        [MOVE_PIECES-1:0][MOVE_LOW_W-1:0] turn_im_cos_c6;
  (* keep *)logic        [MOVE_PIECES-1:0][MOVE_LOW_W-1:0] sine_im_c6;
  (* keep *)logic        [MOVE_PIECES-1:0][MOVE_LOW_W-1:0] sine_re_c6;
  logic signed [EQ_STEP_W-1:0]                           sine_table_im;
  logic signed [EQ_STEP_W-1:0]                           sine_table_re;
  logic                                                  moved_c6;
  logic                                                  read_c5;
  // The stream of each read is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [STREAM_W-1:0]                            read_stream_c5;
  logic        [STREAM_W-1:0]                            ram_read_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [EQ_TRACK_ADDR_W-1:0]                     base_c5;

  // The table holds the cosine only, and the sine is read a quarter turn back, which only
  // decrements the top two bits of the index
  assign sine_index_c5 = turn_index_c5 - EQ_TURN_INDEX_W'(QUARTER_TURN);
  assign turn_table_re = usable_c1 ? EQ_TRACK_TURN_COS[turn_index_c5] : UNIT;
  assign turn_table_im = usable_c1 ? EQ_TRACK_TURN_COS[sine_index_c5] : '0;
  assign sine_table_im = earlier_c0 ? -turn_table_im : turn_table_im;
  assign sine_table_re = earlier_c0 ? -turn_table_re : turn_table_re;

  always_ff @(posedge clk) begin
    if (beat[5] && lead_c0) begin
      turn_re_c6 <= turn_table_re;
      turn_im_c6 <= turn_table_im;
      for (int k = 0; k < MOVE_PIECES; k++) begin
        turn_re_cos_c6[k] <= turn_half(turn_table_re, k / 2);
        turn_im_cos_c6[k] <= turn_half(turn_table_im, k / 2);
        sine_im_c6[k]     <= turn_half(sine_table_im, k / 2);
        sine_re_c6[k]     <= turn_half(sine_table_re, k / 2);
      end
    end
    if (beat[4]) begin
      read_c5        <= state_valid_c1;
      read_stream_c5 <= stream_c0;
      base_c5        <= (EQ_TRACK_ADDR_W'(stream_c0) << 4) + (EQ_TRACK_ADDR_W'(stream_c0) << 2);
    end
    if (beat[5]) moved_c6 <= later_c0 || earlier_c0;
  end

  // Exponent of the stored channel, for the realignment
  logic [EQ_PEXP_W-1:0] state_exp_c8;

  always_ff @(posedge clk) begin
    if (beat[7]) state_exp_c8 <= state_exp_c0;
  end

  // Blend and update context, once the pilot exponent is known
  logic                       blend_c13;
  logic                       antenna_c13;
  blx_eq_track_job_t          job_c13;
  logic [      EQ_PEXP_W-1:0] pilot_exp_c13;
  logic [EQ_TRACK_DROP_W-1:0] drop_c13;

  always_ff @(posedge clk) begin
    if (beat[12]) begin
      blend_c13 <= state_valid_c1 && usable_c1;
      antenna_c13 <= antenna_c0;
      // A lost job updates no tracked channel
      job_c13 <= '{
          link: link_c0,
          index: '0,
          enable: enable_c0 && !lost_c0,
          shift: shift_c0,
          mod16: mod16_c0,
          state_valid: state_valid_c1
      };
      pilot_exp_c13 <= est_track_exp;
      drop_c13 <= EQ_TRACK_DROP_W'(DROP_BASE) + EQ_TRACK_DROP_W'(est_track_exp) -
          EQ_TRACK_DROP_W'(bin_exp_c0);
    end
  end

  // Data index and the bins' lag: lag[k] is high k + 1 cycles after a data beat. A register named _sN
  // holds the bin's value N cycles after its data beat.
  logic [INDEX_W-1:0] index;
  logic [   LAGS-1:0] lag;
  logic [INDEX_W-1:0] index_lag[LAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
      lag   <= '0;
    end else begin
      lag <= {lag[LAGS-2:0], fft_data_valid};
      if (fft_exp_valid) index <= '0;
      else if (fft_data_valid) index <= index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_data_valid) index_lag[0] <= index;
    for (int k = 1; k < LAGS; k++) begin
      if (lag[k-1]) index_lag[k] <= index_lag[k-1];
    end
  end

  // The index never passes 19. The guard only bounds the table read for synthesis.
  function automatic logic [INDEX_W-1:0] in_table(input logic [INDEX_W-1:0] value);
    return (value < INDEX_W'(NUM_DATA_BINS)) ? value : '0;
  endfunction

  // Bin turn 1: the bin's window move constants, one copy of the half that each piece takes
  (* keep *)logic [MOVE_PIECES-1:0][COEF_LOW_W-1:0] cos_re_s6;
  (* keep *)logic [MOVE_PIECES-1:0][COEF_LOW_W-1:0] cos_im_s6;
  (* keep *)logic [MOVE_PIECES-1:0][COEF_LOW_W-1:0] sin_re_s6;
  (* keep *)logic [MOVE_PIECES-1:0][COEF_LOW_W-1:0] sin_im_s6;

  always_ff @(posedge clk) begin
    if (lag[4]) begin
      for (int k = 0; k < MOVE_PIECES; k++) begin
        cos_re_s6[k] <= coef_half(EQ_DATA_ROT_COS[in_table(index_lag[4])], k % 2);
        cos_im_s6[k] <= coef_half(EQ_DATA_ROT_COS[in_table(index_lag[4])], k % 2);
        sin_re_s6[k] <= coef_half(EQ_DATA_ROT_SIN[in_table(index_lag[4])], k % 2);
        sin_im_s6[k] <= coef_half(EQ_DATA_ROT_SIN[in_table(index_lag[4])], k % 2);
      end
    end
  end

  // Bin turn 2: the predicted turn times the constants, each product in four pieces on a signed
  // high and an unsigned low half of the turn and of the constant, because a product on half of the
  // turn missed the clock, and the RAM address. Piece 2 v + f takes half v of the turn and half f
  // of the constant.
  localparam int MOVE_PIECE_W = (EQ_STEP_W - MOVE_LOW_W + 1) + (EQ_COEF_W - COEF_LOW_W + 1);
  localparam int MOVE_PRODUCT_W = EQ_STEP_W + EQ_COEF_W;
  localparam int MOVE_SUM_W = MOVE_PRODUCT_W + 1;

  typedef logic [MOVE_PIECES-1:0][MOVE_PIECE_W-1:0] move_pieces_t;

  function automatic logic signed [MOVE_PIECE_W-1:0] move_piece(
      input logic [MOVE_LOW_W-1:0] value, input logic [COEF_LOW_W-1:0] constant,
      input int value_part, input int constant_part);
    logic signed [MOVE_LOW_W:0] value_piece;
    logic signed [COEF_LOW_W:0] constant_piece;
    value_piece = (value_part == 1) ? $signed({value[MOVE_LOW_W-1], value}) :
        $signed({1'b0, value});
    constant_piece = (constant_part == 1) ? $signed({constant[COEF_LOW_W-1], constant}) :
        $signed({1'b0, constant});
    return MOVE_PIECE_W'(value_piece * constant_piece);
  endfunction

  function automatic logic signed [MOVE_SUM_W-1:0] move_joined(input move_pieces_t pieces);
    logic signed [MOVE_SUM_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < MOVE_PIECES; k++) begin
      sum = sum +
          (MOVE_SUM_W'($signed(pieces[k])) <<< (MOVE_LOW_W * (k / 2) + COEF_LOW_W * (k % 2)));
    end
    return sum;
  endfunction

  move_pieces_t                 move_re_cos_s7;
  move_pieces_t                 move_im_sin_s7;
  move_pieces_t                 move_im_cos_s7;
  move_pieces_t                 move_re_sin_s7;
  logic signed  [EQ_STEP_W-1:0] turn_re_s7;
  logic signed  [EQ_STEP_W-1:0] turn_im_s7;
  logic                         moved_s7;

  always_ff @(posedge clk) begin
    if (lag[5]) begin
      for (int k = 0; k < MOVE_PIECES; k++) begin
        move_re_cos_s7[k] <= move_piece(turn_re_cos_c6[k], cos_re_s6[k], k / 2, k % 2);
        move_im_cos_s7[k] <= move_piece(turn_im_cos_c6[k], cos_im_s6[k], k / 2, k % 2);
        move_im_sin_s7[k] <= move_piece(sine_im_c6[k], sin_re_s6[k], k / 2, k % 2);
        move_re_sin_s7[k] <= move_piece(sine_re_c6[k], sin_im_s6[k], k / 2, k % 2);
      end
      turn_re_s7 <= turn_re_c6;
      turn_im_s7 <= turn_im_c6;
      moved_s7 <= moved_c6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_read_valid <= 1'b0;
    else ram_read_valid <= lag[4] && read_c5;
  end

  always_ff @(posedge clk) begin
    if (lag[4]) begin
      ram_read_addr   <= base_c5 + EQ_TRACK_ADDR_W'(index_lag[4]);
      ram_read_stream <= read_stream_c5;
    end
  end

  // Bin turn 3: V, rounded half up, or the predicted turn alone without a move
  localparam logic signed [MOVE_SUM_W-1:0] MOVE_HALF = MOVE_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));

  logic signed [MOVE_SUM_W-1:0] move_sum_re;
  logic signed [MOVE_SUM_W-1:0] move_sum_im;
  logic signed [    TURN_W-1:0] bin_turn_re_s8;
  logic signed [    TURN_W-1:0] bin_turn_im_s8;

  assign move_sum_re = move_joined(move_re_cos_s7) - move_joined(move_im_sin_s7) + MOVE_HALF;
  assign move_sum_im = move_joined(move_im_cos_s7) + move_joined(move_re_sin_s7) + MOVE_HALF;

  always_ff @(posedge clk) begin
    if (lag[6]) begin
      bin_turn_re_s8 <= moved_s7 ? TURN_W'(move_sum_re >>> EQ_COEF_FRAC) : TURN_W'(turn_re_s7);
      bin_turn_im_s8 <= moved_s7 ? TURN_W'(move_sum_im >>> EQ_COEF_FRAC) : TURN_W'(turn_im_s7);
    end
  end

  // Stored channel, registered as it leaves the RAM
  blx_eq_track_t stored_s8;

  always_ff @(posedge clk) begin
    if (lag[6]) stored_s8 <= ram_read_data;
  end

  // Realignment to the symbol's pilot exponent: saturated up, rounded half up down
  localparam int ALIGN_W = EQ_TRACK_W + (1 << EQ_PEXP_W);

  // The range test reads only the bits above the state's width, so no compare follows the shift
  function automatic logic signed [EQ_TRACK_W-1:0] saturate_track(
      input logic signed [ALIGN_W-1:0] value);
    localparam logic signed [EQ_TRACK_W-1:0] Max = (1 <<< (EQ_TRACK_W - 1)) - 1;
    localparam logic signed [EQ_TRACK_W-1:0] Min = -(1 <<< (EQ_TRACK_W - 1));
    logic [ALIGN_W-EQ_TRACK_W:0] high;
    high = value[ALIGN_W-1:EQ_TRACK_W-1];
    if (high == '0 || high == '1) return EQ_TRACK_W'(value);
    return value[ALIGN_W-1] ? Min : Max;
  endfunction

  // Down by k, rounded half up, is down by k - 1, plus one, and down by 1, which keeps the add
  // to the state's width
  function automatic logic signed [EQ_TRACK_W-1:0] realign(
      input logic signed [EQ_TRACK_W-1:0] value, input logic [EQ_PEXP_W-1:0] from,
      input logic [EQ_PEXP_W-1:0] to);
    logic signed [EQ_TRACK_W:0] moved;
    if (from >= to) return saturate_track(ALIGN_W'(value) <<< (from - to));
    moved = (EQ_TRACK_W + 1)'(value >>> (to - from - 1'b1)) + (EQ_TRACK_W + 1)'(1);
    return EQ_TRACK_W'(moved >>> 1);
  endfunction

  // Each partial product of the state turn reads its own copy of both operand parts. G_a is split
  // into a signed high and an unsigned low half, and V into a signed high part and two unsigned
  // parts of V_LOW_W bits, because a product on half of V missed the clock.
  localparam int PRODUCTS = 4;
  localparam int G_LOW_W = EQ_TRACK_W / 2;
  localparam int G_HIGH_W = EQ_TRACK_W - G_LOW_W;
  localparam int V_LOW_W = 6;
  localparam int PIECES = 6;
  localparam int PIECE_W = G_HIGH_W + V_LOW_W + 2;
  localparam int JOIN_W = EQ_TRACK_W + TURN_W;
  localparam int SUM_W = JOIN_W + 1;

  logic signed [EQ_TRACK_W-1:0] aligned_re;
  logic signed [EQ_TRACK_W-1:0] aligned_im;
  (* keep *)logic [PRODUCTS-1:0][PIECES-1:0][EQ_TRACK_W-1:0] aligned_s9;
  (* keep *)logic [PRODUCTS-1:0][PIECES-1:0][    TURN_W-1:0] bin_turn_s9;

  assign aligned_re = realign(stored_s8.re, state_exp_c8, est_track_exp);
  assign aligned_im = realign(stored_s8.im, state_exp_c8, est_track_exp);

  always_ff @(posedge clk) begin
    if (lag[7]) begin
      aligned_s9  <= {{PIECES{aligned_im}}, {PIECES{aligned_re}}, {PIECES{aligned_im}},
                      {PIECES{aligned_re}}};
      bin_turn_s9 <= {{PIECES{bin_turn_re_s8}}, {PIECES{bin_turn_im_s8}},
                      {PIECES{bin_turn_im_s8}}, {PIECES{bin_turn_re_s8}}};
    end
  end

  // State turn 1: the six partial products of each product, on the parts of G_a and V
  function automatic logic signed [PIECE_W-1:0] piece(input logic [EQ_TRACK_W-1:0] value,
                                                      input logic [TURN_W-1:0] factor,
                                                      input int value_part, input int factor_part);
    logic signed [G_HIGH_W:0] value_piece;
    logic signed [V_LOW_W:0]  factor_piece;
    value_piece = (value_part == 1) ? (G_HIGH_W + 1)'($signed(value[EQ_TRACK_W-1:G_LOW_W])) :
        $signed({1'b0, value[G_LOW_W-1:0]});
    factor_piece = (factor_part == 2) ? (V_LOW_W + 1)'($signed(factor[TURN_W-1:2*V_LOW_W])) :
        $signed({1'b0, factor[V_LOW_W*factor_part+:V_LOW_W]});
    return PIECE_W'(value_piece * factor_piece);
  endfunction

  function automatic logic signed [SUM_W-1:0] joined(input logic signed [PIECE_W-1:0] pieces[PIECES]);
    logic signed [SUM_W-1:0] sum;
    sum = '0;
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 3; f++) begin
        sum = sum + (SUM_W'(pieces[3*v+f]) <<< (G_LOW_W * v + V_LOW_W * f));
      end
    end
    return sum;
  endfunction

  logic signed [PIECE_W-1:0] pieces_s10[PRODUCTS][PIECES];

  always_ff @(posedge clk) begin
    if (lag[8]) begin
      for (int p = 0; p < PRODUCTS; p++) begin
        for (int v = 0; v < 2; v++) begin
          for (int f = 0; f < 3; f++) begin
            pieces_s10[p][3*v+f] <= piece(aligned_s9[p][3*v+f], bin_turn_s9[p][3*v+f], v, f);
          end
        end
      end
    end
  end

  // State turn 2: each product joined from its pieces
  logic signed [SUM_W-1:0] product_s11[PRODUCTS];

  always_ff @(posedge clk) begin
    if (lag[9]) begin
      for (int p = 0; p < PRODUCTS; p++) product_s11[p] <= joined(pieces_s10[p]);
    end
  end

  // State turn 3: complex sums, rounded half up at the bit that the shift will drop
  localparam logic signed [SUM_W-1:0] STATE_HALF = SUM_W'(1 <<< (EQ_COEF_FRAC - 1));

  logic signed [SUM_W-1:0] turned_sum_re_s12;
  logic signed [SUM_W-1:0] turned_sum_im_s12;

  always_ff @(posedge clk) begin
    if (lag[10]) begin
      turned_sum_re_s12 <= product_s11[0] - product_s11[1] + STATE_HALF;
      turned_sum_im_s12 <= product_s11[2] + product_s11[3] + STATE_HALF;
    end
  end

  // State turn 4: G_t, saturated to the state's width
  function automatic logic signed [EQ_TRACK_W-1:0] saturate_turned(
      input logic signed [SUM_W-1:0] value);
    localparam logic signed [SUM_W-1:0] Max = (1 <<< (EQ_TRACK_W - 1)) - 1;
    localparam logic signed [SUM_W-1:0] Min = -(1 <<< (EQ_TRACK_W - 1));
    logic signed [SUM_W-1:0] moved;
    moved = value >>> EQ_COEF_FRAC;
    if (moved > Max) return EQ_TRACK_W'(Max);
    if (moved < Min) return EQ_TRACK_W'(Min);
    return EQ_TRACK_W'(moved);
  endfunction

  always_ff @(posedge clk) begin
    if (lag[11]) begin
      track_bin_turned.re <= saturate_turned(turned_sum_re_s12);
      track_bin_turned.im <= saturate_turned(turned_sum_im_s12);
    end
  end

  assign track_bin_blend = blend_c13;

  // What the update takes of each bin, beside the turned channel
  assign read_bin_valid     = lag[12];
  assign read_bin_antenna   = antenna_c13;
  assign read_bin_pilot_exp = pilot_exp_c13;
  assign read_bin_drop      = drop_c13;

  always_comb begin
    read_bin_job       = job_c13;
    read_bin_job.index = index_lag[12];
  end

endmodule
