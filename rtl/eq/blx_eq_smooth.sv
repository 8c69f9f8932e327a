// Pilot smoothing and normalization. When smoothing is on, the turned reference moves toward the new
// LS values by 2^-shift of the difference, and otherwise the new LS values are taken as they are.
// The result is the stream's new pilot state, and a common shift brings it below 2^14 in magnitude
// as the mantissas that the bin path interpolates.
module blx_eq_smooth
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,

    input logic        [EQ_PREP_PIPE_W-1:0] prep_smooth_pipe,
    input logic                             prep_smooth_on,
    input logic        [               2:0] prep_smooth_shift,
    input blx_eq_ref_t [    NUM_PILOTS-1:0] turn_smooth_reference_e6,
    input blx_eq_ls_t  [    NUM_PILOTS-1:0] cap_smooth_ls,

    output blx_eq_ref_t [NUM_PILOTS-1:0] smooth_prep_pilot_e8,
    output logic        [ EQ_PEXP_W-1:0] smooth_prep_exp_e10,
    output logic        [ EQ_PEXP_W-1:0] smooth_track_exp_e9,
    output blx_eq_pm_t  [NUM_PILOTS-1:0] smooth_bin_pilot,
    output blx_eq_pm_t  [NUM_PILOTS-1:0] smooth_bin_pilot_im
);

  localparam int DIFF_W = EQ_REF_W + 1;

  // Cycles since the exponent beat, as counted in the prep stage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EQ_PREP_PIPE_W-1:0] valid_pipe;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_pipe = prep_smooth_pipe;

  // Smoothing step 1: difference to the new LS values
  logic signed [DIFF_W-1:0] smooth_diff_re_e7[NUM_PILOTS];
  logic signed [DIFF_W-1:0] smooth_diff_im_e7[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        smooth_diff_re_e7[p] <= DIFF_W'(cap_smooth_ls[p].re) -
            DIFF_W'(turn_smooth_reference_e6[p].re);
        smooth_diff_im_e7[p] <= DIFF_W'(cap_smooth_ls[p].im) -
            DIFF_W'(turn_smooth_reference_e6[p].im);
      end
    end
  end

  // Smoothing step 2, which gives the stream's new state
  blx_eq_ref_t [NUM_PILOTS-1:0] pilot_e8;

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        if (prep_smooth_on) begin
          pilot_e8[p].re <= turn_smooth_reference_e6[p].re +
              EQ_REF_W'(smooth_diff_re_e7[p] >>> prep_smooth_shift);
          pilot_e8[p].im <= turn_smooth_reference_e6[p].im +
              EQ_REF_W'(smooth_diff_im_e7[p] >>> prep_smooth_shift);
        end else begin
          pilot_e8[p].re <= EQ_REF_W'(cap_smooth_ls[p].re);
          pilot_e8[p].im <= EQ_REF_W'(cap_smooth_ls[p].im);
        end
      end
    end
  end

  assign smooth_prep_pilot_e8 = pilot_e8;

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

  // Rounding half up adds the last bit shifted out, so the bias needs no add in front of the shift
  function automatic logic signed [EQ_PM_W-1:0] round_pilot(input logic signed [EQ_REF_W-1:0] value,
                                                            input logic [EQ_PEXP_W-1:0] shift);
    logic [EQ_PEXP_W-1:0] last_out;
    logic                 round_up;
    last_out = shift - 1'b1;
    round_up = (shift != '0) && value[$clog2(EQ_REF_W)'(last_out)];
    return EQ_PM_W'(value >>> shift) + EQ_PM_W'(round_up);
  endfunction

  // The products with the imaginary coefficients read their own copy of the mantissas
  (* keep *) blx_eq_pm_t [NUM_PILOTS-1:0] pilot_im_copy;

  assign smooth_bin_pilot_im = pilot_im_copy;

  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        smooth_bin_pilot[p].re <= round_pilot(pilot_e9[p].re, pilot_exp_e9);
        smooth_bin_pilot[p].im <= round_pilot(pilot_e9[p].im, pilot_exp_e9);
        pilot_im_copy[p].re    <= round_pilot(pilot_e9[p].re, pilot_exp_e9);
        pilot_im_copy[p].im    <= round_pilot(pilot_e9[p].im, pilot_exp_e9);
      end
      pilot_exp_e10 <= pilot_exp_e9;
    end
  end

  assign smooth_prep_exp_e10 = pilot_exp_e10;
  assign smooth_track_exp_e9 = pilot_exp_e9;

endmodule
