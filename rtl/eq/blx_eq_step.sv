// Common phase step of each link, measured on the link's last job and used to turn its stored pilots
// before the next job smooths them. The job's CPE correlation is normalized to a unit phasor: the
// CORDIC gives its magnitude, the Newton-Raphson unit the reciprocal of that, and one multiply scales
// the correlation to 14 fraction bits. The new step is then compared with the link's stored one, and
// it is steady when the two agree in angle. The result is written per link about 54 cycles after the
// job's last exponent beat, and read at the next job's exponent beat. The CORDIC's angle of the
// correlation is stored with the step for channel tracking's predicted turn.
module blx_eq_step
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    // The diversity build has 16 links, so the top bit of a link is zero there
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [LINK_W-1:0] prep_step_link,
    /* verilator lint_on UNUSEDSIGNAL */
    output blx_eq_step_t              step_prep_state,

    // Only the correlation, the link and the symbol index are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic     est_trk_cpe_valid,
    input blx_cpe_t est_trk_cpe,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     cpe_step_follows,
    input logic     cpe_step_burst
);

  localparam int LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int LINK_INDEX_W = $clog2(LINKS);
  localparam int CORDIC_STAGES = 14;
  localparam int MAG_W = BIN_W + 1;
  localparam int MAG_MIN = 4096;
  localparam int LOW_W = 9;
  localparam int PARTS = 2;
  localparam int PART_W = BIN_W + LOW_W + 1;
  localparam int HIGH_EXACT_W = BIN_W + EQ_RECIP_W - LOW_W;
  localparam int LOW_EXACT_W = BIN_W + LOW_W;
  localparam int SUM_W = BIN_W + EQ_RECIP_W + 2;
  localparam int AGREE_LOW_W = 8;
  localparam int AGREE_PART_W = EQ_STEP_W + AGREE_LOW_W + 1;
  localparam int AGREE_PRODUCT_W = 2 * EQ_STEP_W;
  localparam int AGREE_SUM_W = AGREE_PRODUCT_W + 1;
  localparam logic signed [EQ_STEP_W-1:0] UNIT = EQ_STEP_W'(1 <<< EQ_STEP_FRAC);
  localparam logic signed [AGREE_SUM_W-1:0] STEADY_MIN = AGREE_SUM_W'(EQ_STEADY_MIN);

  // Job of the correlation, held until the step is written, with one copy of the correlation for each
  // part of its products
  (* keep *)logic [   PARTS-1:0][BIN_W-1:0] corr_re_h;
  (* keep *)logic [   PARTS-1:0][BIN_W-1:0] corr_im_h;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  LINK_W-1:0]            link_h;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SYMBOL_W-1:0]            symbol_h;
  logic                           follows_h;
  logic                           burst_h;

  always_ff @(posedge clk) begin
    if (est_trk_cpe_valid) begin
      corr_re_h <= {PARTS{est_trk_cpe.corr_re}};
      corr_im_h <= {PARTS{est_trk_cpe.corr_im}};
      link_h    <= est_trk_cpe.link;
      symbol_h  <= est_trk_cpe.symbol;
      follows_h <= cpe_step_follows;
      burst_h   <= cpe_step_burst;
    end
  end

  // Magnitude and angle of the correlation
  logic                         mag_valid;
  logic        [     MAG_W-1:0] mag;
  logic signed [EQ_ANGLE_W-1:0] angle;
  logic        [EQ_ANGLE_W-1:0] angle_h;

  blx_cordic_vec #(
      .IN_W   (BIN_W),
      .ANGLE_W(EQ_ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (est_trk_cpe_valid),
      .in_x     (est_trk_cpe.corr_re),
      .in_y     (est_trk_cpe.corr_im),
      .out_valid(mag_valid),
      .out_mag  (mag),
      .out_angle(angle)
  );

  // Its reciprocal. A magnitude below MAG_MIN gives no step, so a zero magnitude only yields an
  // unused reciprocal.
  logic                   mag_large;
  logic                   recip_valid;
  logic [ EQ_RECIP_W-1:0] recip_value;
  logic [  EQ_LEAD_W-1:0] recip_lead;
  logic [EQ_LENGTH_W-1:0] mag_zeros;

  assign mag_zeros = eq_leading_zeros(64'(mag));

  always_ff @(posedge clk) begin
    if (mag_valid) begin
      mag_large <= (mag >= MAG_W'(MAG_MIN));
      angle_h   <= angle;
    end
  end

  blx_nr_recip #(
      .IN_W(MAG_W)
  ) u_mag_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mag_valid),
      .in_value (mag),
      .in_zeros (mag_zeros),
      .out_valid(recip_valid),
      .out_recip(recip_value),
      .out_lead (recip_lead)
  );

  // The reciprocal in one copy for each of the four products, so no register drives more than one
  // multiplier
  logic                                       scale_valid_q0;
  (* keep *)logic [    PARTS-1:0][EQ_RECIP_W-LOW_W-1:0] recip_high_q0;
  (* keep *)logic [    PARTS-1:0][           LOW_W-1:0] recip_low_q0;
  logic [EQ_LEAD_W-1:0]                       lead_q0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_q0 <= 1'b0;
    else scale_valid_q0 <= recip_valid;
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      recip_high_q0 <= {PARTS{recip_value[EQ_RECIP_W-1:LOW_W]}};
      recip_low_q0  <= {PARTS{recip_value[LOW_W-1:0]}};
      lead_q0       <= recip_lead;
    end
  end

  // Correlation times the reciprocal, in two parts of the reciprocal
  logic                        scale_valid_q1;
  logic signed [   PART_W-1:0] re_high_q1;
  logic signed [   PART_W-1:0] im_high_q1;
  logic signed [   PART_W-1:0] re_low_q1;
  logic signed [   PART_W-1:0] im_low_q1;
  logic        [EQ_LEAD_W-1:0] lead_q1;

  // Each part is formed at the width it can reach, which keeps its carry chain short
  function automatic logic signed [HIGH_EXACT_W-1:0] times_high(
      input logic signed [BIN_W-1:0] value, input logic [EQ_RECIP_W-LOW_W-1:0] part);
    return value * $signed({1'b0, part});
  endfunction

  function automatic logic signed [LOW_EXACT_W-1:0] times_low(input logic signed [BIN_W-1:0] value,
                                                              input logic [LOW_W-1:0] part);
    return value * $signed({1'b0, part});
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_q1 <= 1'b0;
    else scale_valid_q1 <= scale_valid_q0;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q0) begin
      re_high_q1 <= PART_W'(times_high(corr_re_h[1], recip_high_q0[0]));
      im_high_q1 <= PART_W'(times_high(corr_im_h[1], recip_high_q0[1]));
      re_low_q1  <= PART_W'(times_low(corr_re_h[0], recip_low_q0[0]));
      im_low_q1  <= PART_W'(times_low(corr_im_h[0], recip_low_q0[1]));
      lead_q1    <= lead_q0;
    end
  end

  // Rounded half up at the bit that the shift will drop
  logic                        scale_valid_q2;
  logic signed [    SUM_W-1:0] re_sum_q2;
  logic signed [    SUM_W-1:0] im_sum_q2;
  logic        [EQ_LEAD_W-1:0] lead_q2;
  logic signed [    SUM_W-1:0] half;

  assign half = SUM_W'(1) <<< lead_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_q2 <= 1'b0;
    else scale_valid_q2 <= scale_valid_q1;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q1) begin
      re_sum_q2 <= (SUM_W'(re_high_q1) <<< LOW_W) + SUM_W'(re_low_q1) + half;
      im_sum_q2 <= (SUM_W'(im_high_q1) <<< LOW_W) + SUM_W'(im_low_q1) + half;
      lead_q2   <= lead_q1;
    end
  end

  // Unit phasor in 14 fraction bits, or no step. The link's stored step is taken alongside, before
  // this job's write replaces it.
  blx_eq_step_t                    step_store      [LINKS];
  logic                            step_valid_q3;
  blx_eq_step_t                    step_q3;
  logic signed  [   EQ_STEP_W-1:0] stored_re_q3;
  logic signed  [   EQ_STEP_W-1:0] stored_im_q3;
  logic                            stored_valid_q3;
  logic         [LINK_INDEX_W-1:0] link_q3;
  logic                            measured;
  logic         [     EQ_LEAD_W:0] drop;
  logic signed  [   EQ_STEP_W-1:0] step_re;
  logic signed  [   EQ_STEP_W-1:0] step_im;

  assign measured = follows_h && mag_large;
  assign drop     = (EQ_LEAD_W + 1)'(lead_q2) + 1'b1;
  assign step_re  = measured ? EQ_STEP_W'(re_sum_q2 >>> drop) : UNIT;
  assign step_im  = measured ? EQ_STEP_W'(im_sum_q2 >>> drop) : '0;

  // One copy of each new component for each part of its product
  (* keep *)logic [PARTS-1:0][EQ_STEP_W-1:0] step_re_q3;
  (* keep *)logic [PARTS-1:0][EQ_STEP_W-1:0] step_im_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q3 <= 1'b0;
    else step_valid_q3 <= scale_valid_q2;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q2) begin
      step_q3.re      <= step_re;
      step_q3.im      <= step_im;
      step_re_q3      <= {PARTS{step_re}};
      step_im_q3      <= {PARTS{step_im}};
      step_q3.valid   <= measured;
      step_q3.steady  <= 1'b0;
      step_q3.symbol  <= symbol_h;
      step_q3.burst   <= burst_h;
      step_q3.angle   <= angle_h;
      stored_re_q3    <= step_store[link_h[LINK_INDEX_W-1:0]].re;
      stored_im_q3    <= step_store[link_h[LINK_INDEX_W-1:0]].im;
      stored_valid_q3 <= step_store[link_h[LINK_INDEX_W-1:0]].valid;
      link_q3         <= link_h[LINK_INDEX_W-1:0];
    end
  end

  // Agreement with the stored step: products, each in two parts of the stored step
  function automatic logic signed [AGREE_PART_W-1:0] times_stored_high(
      input logic signed [EQ_STEP_W-1:0] value, input logic signed [EQ_STEP_W-1:0] stored);
    return value * (EQ_STEP_W - AGREE_LOW_W)'(stored >>> AGREE_LOW_W);
  endfunction

  function automatic logic signed [AGREE_PART_W-1:0] times_stored_low(
      input logic signed [EQ_STEP_W-1:0] value, input logic [AGREE_LOW_W-1:0] stored);
    return value * $signed({1'b0, stored});
  endfunction

  logic                            step_valid_q4;
  blx_eq_step_t                    step_q4;
  logic                            both_valid_q4;
  logic         [LINK_INDEX_W-1:0] link_q4;
  logic signed  [AGREE_PART_W-1:0] agree_re_high_q4;
  logic signed  [AGREE_PART_W-1:0] agree_re_low_q4;
  logic signed  [AGREE_PART_W-1:0] agree_im_high_q4;
  logic signed  [AGREE_PART_W-1:0] agree_im_low_q4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q4 <= 1'b0;
    else step_valid_q4 <= step_valid_q3;
  end

  always_ff @(posedge clk) begin
    if (step_valid_q3) begin
      agree_re_high_q4 <= times_stored_high(step_re_q3[1], stored_re_q3);
      agree_re_low_q4  <= times_stored_low(step_re_q3[0], stored_re_q3[AGREE_LOW_W-1:0]);
      agree_im_high_q4 <= times_stored_high(step_im_q3[1], stored_im_q3);
      agree_im_low_q4  <= times_stored_low(step_im_q3[0], stored_im_q3[AGREE_LOW_W-1:0]);
      both_valid_q4    <= step_q3.valid && stored_valid_q3;
      step_q4          <= step_q3;
      link_q4          <= link_q3;
    end
  end

  // Agreement: products joined
  logic                               step_valid_q5;
  blx_eq_step_t                       step_q5;
  logic                               both_valid_q5;
  logic         [   LINK_INDEX_W-1:0] link_q5;
  logic signed  [AGREE_PRODUCT_W-1:0] agree_re_q5;
  logic signed  [AGREE_PRODUCT_W-1:0] agree_im_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q5 <= 1'b0;
    else step_valid_q5 <= step_valid_q4;
  end

  always_ff @(posedge clk) begin
    if (step_valid_q4) begin
      agree_re_q5   <= (AGREE_PRODUCT_W'(agree_re_high_q4) <<< AGREE_LOW_W) +
          AGREE_PRODUCT_W'(agree_re_low_q4);
      agree_im_q5   <= (AGREE_PRODUCT_W'(agree_im_high_q4) <<< AGREE_LOW_W) +
          AGREE_PRODUCT_W'(agree_im_low_q4);
      both_valid_q5 <= both_valid_q4;
      step_q5 <= step_q4;
      link_q5 <= link_q4;
    end
  end

  // Agreement: sum
  logic                            step_valid_q6;
  blx_eq_step_t                    step_q6;
  logic                            both_valid_q6;
  logic         [LINK_INDEX_W-1:0] link_q6;
  logic signed  [ AGREE_SUM_W-1:0] agree_q6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q6 <= 1'b0;
    else step_valid_q6 <= step_valid_q5;
  end

  always_ff @(posedge clk) begin
    if (step_valid_q5) begin
      agree_q6      <= AGREE_SUM_W'(agree_re_q5) + AGREE_SUM_W'(agree_im_q5);
      both_valid_q6 <= both_valid_q5;
      step_q6       <= step_q5;
      link_q6       <= link_q5;
    end
  end

  // Per-link store, with the steady bit set on the way in
  blx_eq_step_t step_write;

  always_comb begin
    step_write        = step_q6;
    step_write.steady = both_valid_q6 && ((agree_q6 >>> EQ_STEP_FRAC) >= STEADY_MIN);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        step_store[l] <= '{
            re: UNIT,
            im: '0,
            valid: 1'b0,
            steady: 1'b0,
            symbol: '0,
            burst: 1'b0,
            angle: '0
        };
      end
    end else if (step_valid_q6) begin
      step_store[link_q6] <= step_write;
    end
  end

  assign step_prep_state = step_store[prep_step_link[LINK_INDEX_W-1:0]];

endmodule
