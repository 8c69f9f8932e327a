// Per-symbol estimation: the noise estimate and its reciprocal, and the pilot references of each stream.
// The stream's state and the link's common phase step are read as soon as the exponent beat names the
// job, so the stored pilots are turned by the step and the window move, and the previous symbol's LS
// values by the window move, while the capture closes the symbol. The pilots are then smoothed with the
// new LS values, written back and normalized for interpolation, and the turned LS values become the
// reference of the CPE. A burst symbol is equalized as usual but writes back the state it read, with
// its turned LS values and its burst run.
module blx_eq_prep
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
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

    output logic                            prep_cpe_valid,
    output blx_eq_ls_t     [NUM_PILOTS-1:0] prep_cpe_ls,
    output blx_eq_ref_t    [NUM_PILOTS-1:0] prep_cpe_ref,
    output logic           [EQ_RECIP_W-1:0] prep_cpe_recip,
    output logic           [ EQ_LEAD_W-1:0] prep_cpe_lead,
    output logic                            prep_cpe_antenna,
    output blx_eq_job_id_t                  prep_cpe_job
);

  localparam int ROT_PRODUCT_W = EQ_REF_W + EQ_COEF_W;
  localparam int ROT_SUM_W = ROT_PRODUCT_W + 1;
  // The low part of a turn product is the longer path, so it takes one bit less than the high part.
  // Each part of the product stays within 2^24 in magnitude.
  localparam int SPLIT_W = 9;
  localparam int ROT_PART_W = EQ_COEF_W + SPLIT_W + 1;
  localparam int ROT_EXACT_W = ROT_PART_W;
  localparam int PARTS = 2;
  localparam int DIFF_W = EQ_REF_W + 1;
  localparam int NULL_SUM_SHIFT = $clog2(NUM_NULLS);
  localparam int FRAC_ALIGN = NULL_SUM_SHIFT + EQ_FRAC;
  localparam int PIPE_W = 12;
  localparam logic signed [ROT_SUM_W-1:0] ROT_HALF = ROT_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));

  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) return {link[LINK_W-2:0], antenna};
    return link;
  endfunction

  function automatic logic signed [EQ_REF_W-1:0] saturate_ref(
      input logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] value);
    localparam logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] Max = (1 <<< (EQ_REF_W - 1)) - 1;
    localparam logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] Min = -(1 <<< (EQ_REF_W - 1));
    if (value > Max) return EQ_REF_W'(Max);
    if (value < Min) return EQ_REF_W'(Min);
    return EQ_REF_W'(value);
  endfunction

  // Cycles since the exponent beat: valid_pipe[k] is high k + 1 cycles after it. A register named
  // _eN holds its value from cycle N on.
  logic [PIPE_W-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE_W-2:0], fft_exp_valid};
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

  // Each pilot's turn reads its own copy of the step. The sine terms take the step with the sign that
  // the direction of the window move gives them, so each turned component is one sum of two products.
  localparam int SIGNED_STEP_W = EQ_STEP_W + 1;

  (* keep *)logic        [   NUM_PILOTS-1:0][    EQ_STEP_W-1:0] step_re_e1;
  (* keep *)logic        [   NUM_PILOTS-1:0][    EQ_STEP_W-1:0] step_im_e1;
  (* keep *)logic        [   NUM_PILOTS-1:0][SIGNED_STEP_W-1:0] sine_re_e1;
  (* keep *)logic        [   NUM_PILOTS-1:0][SIGNED_STEP_W-1:0] sine_im_e1;
  logic signed [SIGNED_STEP_W-1:0]                    step_re_wide;
  logic signed [SIGNED_STEP_W-1:0]                    step_im_wide;

  assign step_re_wide   = SIGNED_STEP_W'(step_prep_state.re);
  assign step_im_wide   = SIGNED_STEP_W'(step_prep_state.im);

  assign prep_step_link = fft_exp_job.job.link;

  always_ff @(posedge clk) begin
    if (fft_exp_valid) begin
      job_e1       <= fft_exp_job;
      antenna_e1   <= fft_exp_antenna;
      link_step_e1 <= step_prep_state;
      for (int p = 0; p < NUM_PILOTS; p++) begin
        step_re_e1[p] <= step_prep_state.re;
        step_im_e1[p] <= step_prep_state.im;
        sine_re_e1[p] <= fft_exp_job.shift_step[1] ? -step_re_wide : step_re_wide;
        sine_im_e1[p] <= fft_exp_job.shift_step[1] ? step_im_wide : -step_im_wide;
      end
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

  // Turn of each stored pilot: the step, times the pilot's window move constant when the window moved,
  // rounded half up. Without a move the step is taken as it is.
  localparam int TURN_SUM_W = EQ_STEP_W + EQ_COEF_W + 1;
  localparam int STEP_LOW_W = 8;
  localparam int TURN_PART_W = STEP_LOW_W + EQ_COEF_FRAC + 2;
  localparam logic signed [EQ_COEF_W-1:0] TURN_LIMIT = EQ_COEF_W'(1 <<< EQ_COEF_FRAC);
  localparam logic signed [TURN_SUM_W-1:0] TURN_HALF = TURN_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));

  // The sums are formed in two parts of the step, the signed high bits and the low STEP_LOW_W bits.
  // The turn constants stay below 2^14 in magnitude, which bounds each part below 2^23.
  for (genvar p = 0; p < NUM_PILOTS; p++) begin : g_turn_range
    if ((EQ_ROT_COS[p] >= TURN_LIMIT) || (EQ_ROT_COS[p] <= -TURN_LIMIT) ||
        (EQ_ROT_SIN[p] >= TURN_LIMIT) || (EQ_ROT_SIN[p] <= -TURN_LIMIT)) begin : g_error
      $error("blx_eq_prep needs turn constants below 2^14 in magnitude");
    end
  end

  function automatic logic signed [STEP_LOW_W:0] step_high(
      input logic signed [SIGNED_STEP_W-1:0] value);
    return (STEP_LOW_W + 1)'(value >>> STEP_LOW_W);
  endfunction

  function automatic logic signed [STEP_LOW_W:0] step_low(input logic [STEP_LOW_W-1:0] value);
    return $signed({1'b0, value});
  endfunction

  function automatic logic signed [TURN_PART_W-1:0] turn_part(
      input logic signed [STEP_LOW_W:0] cosine_factor, input logic signed [EQ_COEF_W-1:0] cosine,
      input logic signed [STEP_LOW_W:0] sine_factor, input logic signed [EQ_COEF_W-1:0] sine);
    return cosine_factor * cosine + sine_factor * sine;
  endfunction

  logic signed [TURN_PART_W-1:0] turn_re_high_e2 [NUM_PILOTS];
  logic signed [TURN_PART_W-1:0] turn_re_low_e2  [NUM_PILOTS];
  logic signed [TURN_PART_W-1:0] turn_im_high_e2 [NUM_PILOTS];
  logic signed [TURN_PART_W-1:0] turn_im_low_e2  [NUM_PILOTS];
  logic signed [  EQ_STEP_W-1:0] link_step_re_e2;
  logic signed [  EQ_STEP_W-1:0] link_step_im_e2;

  // A later window turns bin k by exp(+j 2 pi k / 32), an earlier one by its conjugate.
  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        turn_re_high_e2[p] <= turn_part(
            step_high(
                SIGNED_STEP_W'($signed(step_re_e1[p]))
            ),
            EQ_ROT_COS[p],
            step_high(
                sine_im_e1[p]
            ),
            EQ_ROT_SIN[p]
        );
        turn_re_low_e2[p] <= turn_part(
            step_low(
                step_re_e1[p][STEP_LOW_W-1:0]
            ),
            EQ_ROT_COS[p],
            step_low(
                sine_im_e1[p][STEP_LOW_W-1:0]
            ),
            EQ_ROT_SIN[p]
        );
        turn_im_high_e2[p] <= turn_part(
            step_high(
                SIGNED_STEP_W'($signed(step_im_e1[p]))
            ),
            EQ_ROT_COS[p],
            step_high(
                sine_re_e1[p]
            ),
            EQ_ROT_SIN[p]
        );
        turn_im_low_e2[p] <= turn_part(
            step_low(
                step_im_e1[p][STEP_LOW_W-1:0]
            ),
            EQ_ROT_COS[p],
            step_low(
                sine_re_e1[p][STEP_LOW_W-1:0]
            ),
            EQ_ROT_SIN[p]
        );
      end
      link_step_re_e2 <= link_step_e1.re;
      link_step_im_e2 <= link_step_e1.im;
    end
  end

  logic signed [TURN_SUM_W-1:0]                           turn_sum_re    [NUM_PILOTS];
  logic signed [TURN_SUM_W-1:0]                           turn_sum_im    [NUM_PILOTS];
  logic signed [ EQ_STEP_W-1:0]                           turn_re        [NUM_PILOTS];
  logic signed [ EQ_STEP_W-1:0]                           turn_im        [NUM_PILOTS];

  // One copy of the turn for each product that reads it
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_re_cos_e3;
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_im_cos_e3;
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_re_sin_e3;
  (* keep *)logic        [NUM_PILOTS-1:0][PARTS-1:0][EQ_STEP_W-1:0] turn_im_sin_e3;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      turn_sum_re[p] = (TURN_SUM_W'(turn_re_high_e2[p]) <<< STEP_LOW_W) +
          TURN_SUM_W'(turn_re_low_e2[p]) + TURN_HALF;
      turn_sum_im[p] = (TURN_SUM_W'(turn_im_high_e2[p]) <<< STEP_LOW_W) +
          TURN_SUM_W'(turn_im_low_e2[p]) + TURN_HALF;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      turn_re[p] = move_e2 ? EQ_STEP_W'(turn_sum_re[p] >>> EQ_COEF_FRAC) : link_step_re_e2;
      turn_im[p] = move_e2 ? EQ_STEP_W'(turn_sum_im[p] >>> EQ_COEF_FRAC) : link_step_im_e2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        for (int part = 0; part < PARTS; part++) begin
          turn_re_cos_e3[p][part] <= turn_re[p];
          turn_im_cos_e3[p][part] <= turn_re[p];
          turn_re_sin_e3[p][part] <= turn_im[p];
          turn_im_sin_e3[p][part] <= turn_im[p];
        end
      end
    end
  end

  // Noise step 1: count and weight
  logic [EQ_COUNT_W-1:0] count_e4;
  logic [           1:0] weight_shift_e4;
  logic [EQ_COUNT_W-1:0] count_next;

  always_comb begin
    if (first_e2) count_next = EQ_COUNT_W'(1);
    else if (&state_e3.count) count_next = state_e3.count;
    else count_next = state_e3.count + 1'b1;
  end

  // Bit length of the stored estimate, kept as the carried length when this symbol restarts it
  logic [EQ_CARRIED_W-1:0] carried_e4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      carried_e4 <= EQ_CARRIED_W'(7'd64 - eq_leading_zeros(64'(state_e3.noise)));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      count_e4 <= count_next;
      weight_shift_e4 <= (count_next >= 8) ? 2'd3 : (count_next >= 4) ? 2'd2 :
                         (count_next >= 2) ? 2'd1 : 2'd0;
    end
  end

  // Noise step 2: difference to the new null sum, in two halves with the high half formed for both
  // borrows, which halves the carry chain
  localparam int NOISE_LOW_W = 20;
  localparam int NOISE_HIGH_W = EQ_NOISE_W - NOISE_LOW_W;

  logic signed [    EQ_NOISE_W:0] noise_diff_e5;
  logic        [   NOISE_LOW_W:0] noise_low_diff;
  logic        [  NOISE_HIGH_W:0] noise_high_diff;
  logic        [  NOISE_HIGH_W:0] noise_high_borrowed;
  logic        [NOISE_HIGH_W-1:0] new_noise_high;
  logic        [NOISE_HIGH_W-1:0] old_noise_high;

  assign new_noise_high = cap_prep_symbol.noise_sum[EQ_NOISE_W-1:NOISE_LOW_W];
  assign old_noise_high = state_e3.noise[EQ_NOISE_W-1:NOISE_LOW_W];
  assign noise_low_diff = {1'b0, cap_prep_symbol.noise_sum[NOISE_LOW_W-1:0]} -
      {1'b0, state_e3.noise[NOISE_LOW_W-1:0]};
  assign noise_high_diff = {1'b0, new_noise_high} - {1'b0, old_noise_high};
  // Adding the complement gives the difference less one in a single adder, where a second
  // subtract would be chained after the first
  assign noise_high_borrowed = {1'b0, new_noise_high} + ~{1'b0, old_noise_high};

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      noise_diff_e5 <= {
        noise_low_diff[NOISE_LOW_W] ? noise_high_borrowed : noise_high_diff,
        noise_low_diff[NOISE_LOW_W-1:0]
      };
    end
  end

  // Noise step 3: weighted step, or a restart on the first symbol of a hop
  logic signed [EQ_NOISE_W:0] noise_step_e6;
  logic [EQ_NOISE_W-1:0] noise_base_e6;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      noise_step_e6 <= first_e2 ? $signed(
          {1'b0, cap_prep_symbol.noise_sum}
      ) : noise_diff_e5 >>> weight_shift_e4;
      noise_base_e6 <= first_e2 ? '0 : state_e3.noise;
    end
  end

  // Noise step 4: running mean, or a restart from the null sum when the burst judgement takes the
  // symbol as a new noise level
  logic [EQ_NOISE_W-1:0] noise_e7;
  logic                  level_e6;

  // The mean lies between the old value and the new sum, so the add cannot wrap.
  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      noise_e7 <= level_e6 ? cap_prep_symbol.noise_sum :
          EQ_NOISE_W'($signed({1'b0, noise_base_e6}) + noise_step_e6);
    end
  end

  // Noise floor and its leading zeros, then the reciprocal
  localparam logic [EQ_LENGTH_W-1:0] FLOOR_ZEROS = EQ_LENGTH_W'(64 - $clog2(EQ_NOISE_FLOOR + 1));

  logic [ EQ_NOISE_W-1:0] noise_floored_e8;
  logic [EQ_LENGTH_W-1:0] noise_zeros_e8;
  logic                   below_floor;

  assign below_floor = noise_e7 < EQ_NOISE_W'(EQ_NOISE_FLOOR);

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      noise_floored_e8 <= below_floor ? EQ_NOISE_W'(EQ_NOISE_FLOOR) : noise_e7;
      noise_zeros_e8   <= below_floor ? FLOOR_ZEROS : eq_leading_zeros(64'(noise_e7));
    end
  end

  logic                  recip_valid;
  logic [EQ_RECIP_W-1:0] recip_value;
  logic [ EQ_LEAD_W-1:0] recip_lead;

  blx_nr_recip #(
      .IN_W(EQ_NOISE_W)
  ) u_noise_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_pipe[7]),
      .in_value (noise_floored_e8),
      .in_zeros (noise_zeros_e8),
      .out_valid(recip_valid),
      .out_recip(recip_value),
      .out_lead (recip_lead)
  );

  // Pilot turn step 1: the stored pilots times their turn, and the previous LS values times the
  // pilot's constant. Each product is formed in two parts, on the high and the low SPLIT_W bits of the
  // value, which the next step adds up with the rest of the sum.
  typedef struct packed {
    logic signed [ROT_PART_W-1:0] high;
    logic signed [ROT_PART_W-1:0] low;
  } split_product_t;

  // Each part is formed at the width it can reach, which keeps its carry chain short. The high part
  // keeps its own width too, so its sign bit drives one row of the multiplier.
  localparam int SPLIT_HIGH_W = EQ_REF_W - SPLIT_W;

  function automatic logic signed [ROT_EXACT_W-1:0] high_product(
      input logic signed [EQ_COEF_W-1:0] factor, input logic signed [SPLIT_HIGH_W-1:0] part);
    return factor * part;
  endfunction

  function automatic logic signed [ROT_EXACT_W-1:0] low_product(
      input logic signed [EQ_COEF_W-1:0] factor, input logic [SPLIT_W-1:0] part);
    return factor * $signed({1'b0, part});
  endfunction

  function automatic split_product_t times_split(input logic signed [EQ_REF_W-1:0] value,
                                                 input logic signed [EQ_COEF_W-1:0] factor_high,
                                                 input logic signed [EQ_COEF_W-1:0] factor_low);
    split_product_t product;
    product.high = ROT_PART_W'(high_product(factor_high, SPLIT_HIGH_W'(value >>> SPLIT_W)));
    product.low  = ROT_PART_W'(low_product(factor_low, value[SPLIT_W-1:0]));
    return product;
  endfunction

  split_product_t ref_re_cos_e4 [NUM_PILOTS];
  split_product_t ref_im_sin_e4 [NUM_PILOTS];
  split_product_t ref_re_sin_e4 [NUM_PILOTS];
  split_product_t ref_im_cos_e4 [NUM_PILOTS];
  split_product_t prev_re_cos_e4[NUM_PILOTS];
  split_product_t prev_im_sin_e4[NUM_PILOTS];
  split_product_t prev_re_sin_e4[NUM_PILOTS];
  split_product_t prev_im_cos_e4[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        ref_re_cos_e4[p] <= times_split(
            state_e3.pilot[p].re, turn_re_cos_e3[p][1], turn_re_cos_e3[p][0]
        );
        ref_im_sin_e4[p] <= times_split(
            pilot_sin_e3[p].im, turn_im_sin_e3[p][1], turn_im_sin_e3[p][0]
        );
        ref_re_sin_e4[p] <= times_split(
            pilot_sin_e3[p].re, turn_re_sin_e3[p][1], turn_re_sin_e3[p][0]
        );
        ref_im_cos_e4[p] <= times_split(
            state_e3.pilot[p].im, turn_im_cos_e3[p][1], turn_im_cos_e3[p][0]
        );
        prev_re_cos_e4[p] <= times_split(
            EQ_REF_W'(state_e3.previous[p].re), EQ_ROT_COS[p], EQ_ROT_COS[p]
        );
        prev_im_sin_e4[p] <= times_split(
            EQ_REF_W'(state_e3.previous[p].im), EQ_ROT_SIN[p], EQ_ROT_SIN[p]
        );
        prev_re_sin_e4[p] <= times_split(
            EQ_REF_W'(state_e3.previous[p].re), EQ_ROT_SIN[p], EQ_ROT_SIN[p]
        );
        prev_im_cos_e4[p] <= times_split(
            EQ_REF_W'(state_e3.previous[p].im), EQ_ROT_COS[p], EQ_ROT_COS[p]
        );
      end
    end
  end

  // Pilot turn step 2: sums, rounded half up
  function automatic logic signed [ROT_SUM_W-1:0] joined(input split_product_t product);
    return (ROT_SUM_W'(product.high) <<< SPLIT_W) + ROT_SUM_W'(product.low);
  endfunction

  function automatic logic signed [ROT_SUM_W-1:0] turn_sum(
      input split_product_t straight, input split_product_t other, input logic add_other);
    if (add_other) return joined(straight) + joined(other) + ROT_HALF;
    return joined(straight) - joined(other) + ROT_HALF;
  endfunction

  logic signed [ROT_SUM_W-1:0] ref_sum_re_e5 [NUM_PILOTS];
  logic signed [ROT_SUM_W-1:0] ref_sum_im_e5 [NUM_PILOTS];
  logic signed [ROT_SUM_W-1:0] prev_sum_re_e5[NUM_PILOTS];
  logic signed [ROT_SUM_W-1:0] prev_sum_im_e5[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        ref_sum_re_e5[p]  <= turn_sum(ref_re_cos_e4[p], ref_im_sin_e4[p], 1'b0);
        ref_sum_im_e5[p]  <= turn_sum(ref_im_cos_e4[p], ref_re_sin_e4[p], 1'b1);
        prev_sum_re_e5[p] <= turn_sum(prev_re_cos_e4[p], prev_im_sin_e4[p], move_down_e2);
        prev_sum_im_e5[p] <= turn_sum(prev_im_cos_e4[p], prev_re_sin_e4[p], !move_down_e2);
      end
    end
  end

  // Aligned reference, always turned, and previous LS values, turned or as stored
  blx_eq_ref_t [NUM_PILOTS-1:0] ref_aligned_e6;
  blx_eq_ref_t [NUM_PILOTS-1:0] previous_aligned_e6;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        ref_aligned_e6[p].re <= saturate_ref(ref_sum_re_e5[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
        ref_aligned_e6[p].im <= saturate_ref(ref_sum_im_e5[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
        if (!state_e3.seeded) begin
          previous_aligned_e6[p] <= '0;
        end else if (move_e2) begin
          previous_aligned_e6[p].re <= saturate_ref(prev_sum_re_e5[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
          previous_aligned_e6[p].im <= saturate_ref(prev_sum_im_e5[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
        end else begin
          previous_aligned_e6[p].re <= EQ_REF_W'(state_e3.previous[p].re);
          previous_aligned_e6[p].im <= EQ_REF_W'(state_e3.previous[p].im);
        end
      end
    end
  end

  // Smoothing step 1: difference to the new LS values
  logic signed [DIFF_W-1:0] smooth_diff_re_e7[NUM_PILOTS];
  logic signed [DIFF_W-1:0] smooth_diff_im_e7[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        smooth_diff_re_e7[p] <= DIFF_W'(cap_prep_symbol.ls[p].re) - DIFF_W'(ref_aligned_e6[p].re);
        smooth_diff_im_e7[p] <= DIFF_W'(cap_prep_symbol.ls[p].im) - DIFF_W'(ref_aligned_e6[p].im);
      end
    end
  end

  // Smoothing step 2, which gives the stream's new state
  logic                         smooth_on;
  logic        [           2:0] smooth_shift;
  blx_eq_ref_t [NUM_PILOTS-1:0] pilot_e8;

  assign smooth_on    = !first_e2 && usable_e2 && job_e1.job.cfg.smooth_en;
  assign smooth_shift = job_e1.job.cfg.smooth_shift;

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        if (smooth_on) begin
          pilot_e8[p].re <= ref_aligned_e6[p].re + EQ_REF_W'(smooth_diff_re_e7[p] >>> smooth_shift);
          pilot_e8[p].im <= ref_aligned_e6[p].im + EQ_REF_W'(smooth_diff_im_e7[p] >>> smooth_shift);
        end else begin
          pilot_e8[p].re <= EQ_REF_W'(cap_prep_symbol.ls[p].re);
          pilot_e8[p].im <= EQ_REF_W'(cap_prep_symbol.ls[p].im);
        end
      end
    end
  end

  // Burst judgement, known from cycle 6 on. Its strobe is only watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic burst_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic burst_stream_e6;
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

  // The turned LS values fit 19 bits, as the specification shows, so the top bit is dropped
  blx_eq_ls_t [NUM_PILOTS-1:0] previous_kept;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      previous_kept[p].re = EQ_LS_W'(previous_aligned_e6[p].re);
      previous_kept[p].im = EQ_LS_W'(previous_aligned_e6[p].im);
    end
  end

  assign state_write       = valid_pipe[7];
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

  // Normalizing shift: the pilots are brought below 2^14 in magnitude
  logic        [  EQ_PEXP_W-1:0] pilot_exp_e9;
  blx_eq_ref_t [ NUM_PILOTS-1:0] pilot_e9;
  logic        [EQ_LENGTH_W-1:0] pilot_length;

  always_comb begin
    logic [63:0] magnitude;
    magnitude = '0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      magnitude |= eq_fit_magnitude(64'(pilot_e8[p].re));
      magnitude |= eq_fit_magnitude(64'(pilot_e8[p].im));
    end
    pilot_length = eq_bitlen(magnitude);
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[7]) begin
      pilot_exp_e9 <= (pilot_length > EQ_LENGTH_W'(EQ_PM_LIMIT_BITS)) ?
          EQ_PEXP_W'(pilot_length - EQ_LENGTH_W'(EQ_PM_LIMIT_BITS)) : '0;
      pilot_e9 <= pilot_e8;
    end
  end

  // Pilot mantissas, rounded half up, which the bin path takes from the next cycle on
  logic [EQ_PEXP_W-1:0] pilot_exp_e10;

  function automatic logic signed [EQ_PM_W-1:0] round_pilot(input logic signed [EQ_REF_W-1:0] value,
                                                            input logic [EQ_PEXP_W-1:0] shift);
    logic signed [EQ_REF_W:0] biased;
    biased = (EQ_REF_W + 1)'(value);
    if (shift != 0) biased = biased + ((EQ_REF_W + 1)'(1) <<< (shift - 1'b1));
    return EQ_PM_W'(biased >>> shift);
  endfunction

  // The products with the imaginary coefficients read their own copy of the mantissas
  (* keep *) blx_eq_pm_t [NUM_PILOTS-1:0] pilot_im_copy;

  assign prep_bin_pilot_valid = valid_pipe[8];
  assign prep_bin_pilot_im    = pilot_im_copy;

  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        prep_bin_pilot[p].re <= round_pilot(pilot_e9[p].re, pilot_exp_e9);
        prep_bin_pilot[p].im <= round_pilot(pilot_e9[p].im, pilot_exp_e9);
        pilot_im_copy[p].re  <= round_pilot(pilot_e9[p].re, pilot_exp_e9);
        pilot_im_copy[p].im  <= round_pilot(pilot_e9[p].im, pilot_exp_e9);
      end
      pilot_exp_e10 <= pilot_exp_e9;
    end
  end

  // Symbol context for the bin path, once the reciprocal is out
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

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      prep_bin_symbol.erase <= symbol_erase;
      prep_bin_symbol.recip <= recip_value;
      recip_im_copy <= recip_value;
      prep_bin_symbol.c_shift <= c_shift;
      prep_bin_symbol.u_shift <= u_shift;
      prep_bin_symbol.antenna <= antenna_e1;
      prep_bin_symbol.hdr <= '{
          link: job_e1.job.link,
          epoch: job_e1.job.epoch,
          hop: job_e1.job.hop,
          symbol: job_e1.job.symbol,
          mod16: job_e1.job.cfg.mod16,
          acq_miss: job_e1.job.acq_miss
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
          blind: blind_job_e6
      };
    end
  end

endmodule
