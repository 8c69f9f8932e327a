// Noise estimate of one antenna symbol and its reciprocal. The stream's stored estimate moves toward
// the symbol's null sum by a step weighted by the number of symbols behind it, restarts from the
// null sum on the first symbol of a hop or when the burst judgement takes the symbol as a new noise
// level, and is floored before the Newton-Raphson reciprocal.
module blx_eq_noise
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [EQ_PREP_PIPE_W-1:0] prep_noise_pipe,
    input logic                      prep_noise_first_e2,
    input logic [    EQ_NOISE_W-1:0] prep_noise_stored_e3,
    input logic [    EQ_COUNT_W-1:0] prep_noise_count_e3,
    input logic [    EQ_NOISE_W-1:0] cap_noise_sum,
    input logic                      burst_noise_level_e6,

    output logic [  EQ_COUNT_W-1:0] noise_prep_count_e4,
    output logic [EQ_CARRIED_W-1:0] noise_prep_carried_e4,
    output logic [  EQ_NOISE_W-1:0] noise_prep_value_e7,
    output logic                    noise_prep_recip_valid,
    output logic [  EQ_RECIP_W-1:0] noise_prep_recip,
    output logic [   EQ_LEAD_W-1:0] noise_prep_lead
);

  // Cycles since the exponent beat, as counted in the prep stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EQ_PREP_PIPE_W-1:0] valid_pipe;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_pipe = prep_noise_pipe;

  // Noise step 1: count and weight
  logic [EQ_COUNT_W-1:0] count_e4;
  logic [           1:0] weight_shift_e4;
  logic [EQ_COUNT_W-1:0] count_next;

  always_comb begin
    if (prep_noise_first_e2) count_next = EQ_COUNT_W'(1);
    else if (&prep_noise_count_e3) count_next = prep_noise_count_e3;
    else count_next = prep_noise_count_e3 + 1'b1;
  end

  // Bit length of the stored estimate, kept as the carried length when this symbol restarts it
  logic [EQ_CARRIED_W-1:0] carried_e4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      carried_e4 <= EQ_CARRIED_W'(7'd64 - eq_leading_zeros(64'(prep_noise_stored_e3)));
    end
  end

  // A restart takes the mean from zero. Its count is 1, so its weight shift is 0 and the step is the
  // whole null sum.
  logic [EQ_NOISE_W-1:0] noise_base_e4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      count_e4 <= count_next;
      weight_shift_e4 <= (count_next >= 8) ? 2'd3 : (count_next >= 4) ? 2'd2 :
                         (count_next >= 2) ? 2'd1 : 2'd0;
      noise_base_e4 <= prep_noise_first_e2 ? '0 : prep_noise_stored_e3;
    end
  end

  assign noise_prep_count_e4   = count_e4;
  assign noise_prep_carried_e4 = carried_e4;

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

  assign new_noise_high = cap_noise_sum[EQ_NOISE_W-1:NOISE_LOW_W];
  assign old_noise_high = noise_base_e4[EQ_NOISE_W-1:NOISE_LOW_W];
  assign noise_low_diff = {1'b0, cap_noise_sum[NOISE_LOW_W-1:0]} -
      {1'b0, noise_base_e4[NOISE_LOW_W-1:0]};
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

  // Noise step 3: weighted step, added to the base in its low half
  // The mean is added in two halves across steps 3 and 4, with the carry between them registered,
  // because a whole 39-bit add behind the weight select left too little time in one step.
  logic [  EQ_NOISE_W-1:0] noise_step;
  logic [   NOISE_LOW_W:0] noise_low_sum;
  logic [ NOISE_LOW_W-1:0] noise_low_e6;
  logic                    noise_carry_e6;
  logic [NOISE_HIGH_W-1:0] noise_base_high_e6;
  logic [NOISE_HIGH_W-1:0] noise_step_high_e6;

  assign noise_step = EQ_NOISE_W'(noise_diff_e5 >>> weight_shift_e4);
  assign noise_low_sum = {1'b0, noise_base_e4[NOISE_LOW_W-1:0]} +
      {1'b0, noise_step[NOISE_LOW_W-1:0]};

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      noise_low_e6       <= noise_low_sum[NOISE_LOW_W-1:0];
      noise_carry_e6     <= noise_low_sum[NOISE_LOW_W];
      noise_base_high_e6 <= noise_base_e4[EQ_NOISE_W-1:NOISE_LOW_W];
      noise_step_high_e6 <= noise_step[EQ_NOISE_W-1:NOISE_LOW_W];
    end
  end

  // Noise step 4: running mean, or a restart from the null sum when the burst judgement takes the
  // symbol as a new noise level
  logic [EQ_NOISE_W-1:0] noise_e7;

  // The mean lies between the old value and the new sum, so the add cannot wrap.
  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      noise_e7 <= burst_noise_level_e6 ? cap_noise_sum : {
        noise_base_high_e6 + noise_step_high_e6 + NOISE_HIGH_W'(noise_carry_e6), noise_low_e6
      };
    end
  end

  assign noise_prep_value_e7 = noise_e7;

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

  blx_nr_recip #(
      .IN_W(EQ_NOISE_W)
  ) u_noise_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_pipe[7]),
      .in_value (noise_floored_e8),
      .in_zeros (noise_zeros_e8),
      .out_valid(noise_prep_recip_valid),
      .out_recip(noise_prep_recip),
      .out_lead (noise_prep_lead)
  );

endmodule
