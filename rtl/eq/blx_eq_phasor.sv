// Unit phasor of a 16-bit complex correlation, in 14 fraction bits. The CORDIC gives the magnitude
// and angle, the Newton-Raphson unit the reciprocal of the magnitude, and one multiply per component
// scales the held correlation by it, rounded half up. A magnitude below MAG_MIN is flagged, and the
// user then takes no turn in place of the phasor. The common phase step and tracking's decision
// angle both normalize through this module.
module blx_eq_phasor
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic signed [BIN_W-1:0] in_re,
    input logic signed [BIN_W-1:0] in_im,

    output logic                         out_valid,
    output logic signed [ EQ_STEP_W-1:0] out_re,
    output logic signed [ EQ_STEP_W-1:0] out_im,
    output logic                         out_large,
    output logic        [EQ_ANGLE_W-1:0] out_angle
);

  localparam int CORDIC_STAGES = 14;
  localparam int MAG_W = BIN_W + 1;
  localparam int MAG_MIN = 4096;
  localparam int LOW_W = 9;
  localparam int PARTS = 2;
  localparam int PART_W = BIN_W + LOW_W + 1;
  localparam int HIGH_EXACT_W = BIN_W + EQ_RECIP_W - LOW_W;
  localparam int LOW_EXACT_W = BIN_W + LOW_W;
  localparam int SUM_W = BIN_W + EQ_RECIP_W + 2;

  // Correlation held for the scaling, one copy for each part of its products
  (* keep *)logic [PARTS-1:0][BIN_W-1:0] corr_re_h;
  (* keep *)logic [PARTS-1:0][BIN_W-1:0] corr_im_h;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      corr_re_h <= {PARTS{in_re}};
      corr_im_h <= {PARTS{in_im}};
    end
  end

  // Magnitude and angle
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
      .in_valid (in_valid),
      .in_x     (in_re),
      .in_y     (in_im),
      .out_valid(mag_valid),
      .out_mag  (mag),
      .out_angle(angle)
  );

  // Its reciprocal. A magnitude below MAG_MIN gives no phasor, so a zero magnitude only yields an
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
  logic        [  EQ_LEAD_W:0] drop;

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

  // Phasor, valid with the sums and held until the next correlation's
  assign drop      = (EQ_LEAD_W + 1)'(lead_q2) + 1'b1;
  assign out_valid = scale_valid_q2;
  assign out_re    = EQ_STEP_W'(re_sum_q2 >>> drop);
  assign out_im    = EQ_STEP_W'(im_sum_q2 >>> drop);
  assign out_large = mag_large;
  assign out_angle = angle_h;

endmodule
