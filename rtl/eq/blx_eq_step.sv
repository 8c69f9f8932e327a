// Common phase step of each link, measured on the link's last job and used to turn its stored pilots
// before the next job smooths them. The job's CPE correlation is normalized to a unit phasor in 14
// fraction bits by blx_eq_phasor. The new step is then compared with the link's stored one, and
// it is steady when the two agree in angle. The result is written per link about 54 cycles after the
// job's last exponent beat, unless the job was lost, and read at the next job's exponent beat. The
// CORDIC's angle of the correlation is stored with the step for channel tracking's predicted turn.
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
    input logic     cpe_step_burst,
    input logic     cpe_step_lost
);

  localparam int LINKS = NUM_STREAMS / NUM_ANTENNAS;
  localparam int LINK_INDEX_W = $clog2(LINKS);
  localparam int PARTS = 2;
  localparam int AGREE_LOW_W = 8;
  localparam int AGREE_PRODUCT_W = 2 * EQ_STEP_W;
  localparam int AGREE_SUM_W = AGREE_PRODUCT_W + 1;
  localparam logic signed [EQ_STEP_W-1:0] UNIT = EQ_STEP_W'(1 <<< EQ_STEP_FRAC);
  localparam logic signed [AGREE_SUM_W-1:0] STEADY_MIN = AGREE_SUM_W'(EQ_STEADY_MIN);

  // Job of the correlation, held until the step is written
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  LINK_W-1:0] link_h;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SYMBOL_W-1:0] symbol_h;
  logic                follows_h;
  logic                burst_h;
  logic                lost_h;

  always_ff @(posedge clk) begin
    if (est_trk_cpe_valid) begin
      link_h    <= est_trk_cpe.link;
      symbol_h  <= est_trk_cpe.symbol;
      follows_h <= cpe_step_follows;
      burst_h   <= cpe_step_burst;
      lost_h    <= cpe_step_lost;
    end
  end

  // Correlation normalized to a unit phasor
  logic                         phasor_valid;
  logic signed [ EQ_STEP_W-1:0] phasor_re;
  logic signed [ EQ_STEP_W-1:0] phasor_im;
  logic                         phasor_large;
  logic        [EQ_ANGLE_W-1:0] phasor_angle;

  blx_eq_phasor u_phasor (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (est_trk_cpe_valid),
      .in_re    (est_trk_cpe.corr_re),
      .in_im    (est_trk_cpe.corr_im),
      .out_valid(phasor_valid),
      .out_re   (phasor_re),
      .out_im   (phasor_im),
      .out_large(phasor_large),
      .out_angle(phasor_angle)
  );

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
  logic signed  [   EQ_STEP_W-1:0] step_re;
  logic signed  [   EQ_STEP_W-1:0] step_im;

  assign measured = follows_h && phasor_large;
  assign step_re  = measured ? phasor_re : UNIT;
  assign step_im  = measured ? phasor_im : '0;

  // One copy of each new component for each part of its product
  (* keep *)logic [PARTS-1:0][EQ_STEP_W-1:0] step_re_q3;
  (* keep *)logic [PARTS-1:0][EQ_STEP_W-1:0] step_im_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q3 <= 1'b0;
    else step_valid_q3 <= phasor_valid;
  end

  always_ff @(posedge clk) begin
    if (phasor_valid) begin
      step_q3.re      <= step_re;
      step_q3.im      <= step_im;
      step_re_q3      <= {PARTS{step_re}};
      step_im_q3      <= {PARTS{step_im}};
      step_q3.valid   <= measured;
      step_q3.steady  <= 1'b0;
      step_q3.symbol  <= symbol_h;
      step_q3.burst   <= burst_h;
      step_q3.angle   <= phasor_angle;
      stored_re_q3    <= step_store[link_h[LINK_INDEX_W-1:0]].re;
      stored_im_q3    <= step_store[link_h[LINK_INDEX_W-1:0]].im;
      stored_valid_q3 <= step_store[link_h[LINK_INDEX_W-1:0]].valid;
      link_q3         <= link_h[LINK_INDEX_W-1:0];
    end
  end

  // Agreement with the stored step: products, each in four parts, on the halves of the new step and of
  // the stored one
  localparam int AGREE_QUARTER_W = 2 * AGREE_LOW_W + 1;

  function automatic logic signed [AGREE_QUARTER_W-1:0] times_quarter(
      input logic signed [AGREE_LOW_W:0] value, input logic signed [AGREE_LOW_W:0] stored);
    return value * stored;
  endfunction

  // Signed high half and unsigned low half of a step component
  function automatic logic signed [AGREE_LOW_W:0] half_high(
      input logic signed [EQ_STEP_W-1:0] value);
    return (AGREE_LOW_W + 1)'(value >>> AGREE_LOW_W);
  endfunction

  function automatic logic signed [AGREE_LOW_W:0] half_low(input logic [AGREE_LOW_W-1:0] value);
    return $signed({1'b0, value});
  endfunction

  logic                               step_valid_q4;
  blx_eq_step_t                       step_q4;
  logic                               both_valid_q4;
  logic         [   LINK_INDEX_W-1:0] link_q4;
  logic signed  [AGREE_QUARTER_W-1:0] agree_re_q4   [PARTS][PARTS];
  logic signed  [AGREE_QUARTER_W-1:0] agree_im_q4   [PARTS][PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q4 <= 1'b0;
    else step_valid_q4 <= step_valid_q3;
  end

  // Each half of each copy of the new step is an operand of one part
  always_ff @(posedge clk) begin
    if (step_valid_q3) begin
      agree_re_q4[1][1] <= times_quarter(half_high(step_re_q3[1]), half_high(stored_re_q3));
      agree_re_q4[1][0] <= times_quarter(
          half_high(step_re_q3[0]), half_low(stored_re_q3[AGREE_LOW_W-1:0])
      );
      agree_re_q4[0][1] <= times_quarter(
          half_low(step_re_q3[0][AGREE_LOW_W-1:0]), half_high(stored_re_q3)
      );
      agree_re_q4[0][0] <= times_quarter(
          half_low(step_re_q3[1][AGREE_LOW_W-1:0]), half_low(stored_re_q3[AGREE_LOW_W-1:0])
      );
      agree_im_q4[1][1] <= times_quarter(half_high(step_im_q3[1]), half_high(stored_im_q3));
      agree_im_q4[1][0] <= times_quarter(
          half_high(step_im_q3[0]), half_low(stored_im_q3[AGREE_LOW_W-1:0])
      );
      agree_im_q4[0][1] <= times_quarter(
          half_low(step_im_q3[0][AGREE_LOW_W-1:0]), half_high(stored_im_q3)
      );
      agree_im_q4[0][0] <= times_quarter(
          half_low(step_im_q3[1][AGREE_LOW_W-1:0]), half_low(stored_im_q3[AGREE_LOW_W-1:0])
      );
      both_valid_q4 <= step_q3.valid && stored_valid_q3;
      step_q4 <= step_q3;
      link_q4 <= link_q3;
    end
  end

  // Agreement: products joined
  function automatic logic signed [AGREE_PRODUCT_W-1:0] joined(
      input logic signed [AGREE_QUARTER_W-1:0] high_high,
      input logic signed [AGREE_QUARTER_W-1:0] high_low,
      input logic signed [AGREE_QUARTER_W-1:0] low_high,
      input logic signed [AGREE_QUARTER_W-1:0] low_low);
    return (AGREE_PRODUCT_W'(high_high) <<< (2 * AGREE_LOW_W)) +
        (AGREE_PRODUCT_W'(high_low) <<< AGREE_LOW_W) + (AGREE_PRODUCT_W'(low_high) <<< AGREE_LOW_W) +
        AGREE_PRODUCT_W'(low_low);
  endfunction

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
      agree_re_q5 <= joined(
          agree_re_q4[1][1], agree_re_q4[1][0], agree_re_q4[0][1], agree_re_q4[0][0]
      );
      agree_im_q5 <= joined(
          agree_im_q4[1][1], agree_im_q4[1][0], agree_im_q4[0][1], agree_im_q4[0][0]
      );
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

  // Per-link store, with the steady bit set on the way in. A lost job leaves the link's step, its
  // symbol index and its burst bit as they were, so the next job does not follow it. The job's bits
  // are held until the next CPE, at least 32 cycles on.
  blx_eq_step_t step_write;
  logic         store_write;

  assign store_write = step_valid_q6 && !lost_h;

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
    end else if (store_write) begin
      step_store[link_q6] <= step_write;
    end
  end

  assign step_prep_state = step_store[prep_step_link[LINK_INDEX_W-1:0]];

endmodule
