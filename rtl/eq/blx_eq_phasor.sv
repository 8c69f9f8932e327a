// Unit phasor of a 16-bit complex correlation, in 14 fraction bits. The CORDIC gives the magnitude
// and angle, the Newton-Raphson unit the reciprocal of the magnitude, and the held correlation is
// scaled by it and rounded half up. A magnitude below MAG_MIN is flagged, and the user then takes
// no turn in place of the phasor. The common phase step and tracking's decision angle both
// normalize through this module.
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
  localparam int SLICE_W = 4;
  localparam int SLICES = EQ_RECIP_W / SLICE_W;
  localparam int BYTE_W = BIN_W / 2;
  localparam int BYTES = 2;
  localparam int PIECE_W = BYTE_W + SLICE_W;
  localparam int SUM_W = BIN_W + EQ_RECIP_W + 2;
  localparam int LOW_W = SUM_W / 2;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int LOW_SUM_W = LOW_W + 4;

  // Correlation held for the scaling
  logic [BIN_W-1:0] corr_re_h;
  logic [BIN_W-1:0] corr_im_h;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      corr_re_h <= in_re;
      corr_im_h <= in_im;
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

  // Correlation times the reciprocal, as each correlation byte times each reciprocal slice. The
  // held correlation is read when the reciprocal arrives, 22 cycles after it was taken. The next
  // correlation comes at least 32 cycles after it, so the hold is never overwritten first.
  logic                                       scale_valid_q0;
  logic [ SLICES-1:0][BYTES-1:0][PIECE_W-1:0] re_piece_q0;
  logic [ SLICES-1:0][BYTES-1:0][PIECE_W-1:0] im_piece_q0;
  logic [  SUM_W-1:0]                         half_q0;
  logic [EQ_LEAD_W:0]                         drop_q0;
  logic [  SUM_W-1:0]                         half;

  // The high byte is signed and the low byte is not
  function automatic logic [PIECE_W-1:0] times_slice(input logic [BIN_W-1:0] value, input int part,
                                                     input logic [SLICE_W-1:0] slice);
    if (part == BYTES - 1) begin
      return $signed(value[BIN_W-1-:BYTE_W]) * $signed({1'b0, slice});
    end
    return value[BYTE_W-1:0] * slice;
  endfunction

  assign half = SUM_W'(1) << recip_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_q0 <= 1'b0;
    else scale_valid_q0 <= recip_valid;
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int part = 0; part < BYTES; part++) begin
          re_piece_q0[slice][part] <= times_slice(
              corr_re_h, part, recip_value[slice*SLICE_W+:SLICE_W]
          );
          im_piece_q0[slice][part] <= times_slice(
              corr_im_h, part, recip_value[slice*SLICE_W+:SLICE_W]
          );
        end
      end
      half_q0 <= half;
      drop_q0 <= (EQ_LEAD_W + 1)'(recip_lead) + 1'b1;
    end
  end

  // The pieces and the rounding half added in two halves of the sum. The low half keeps its carry,
  // which the next stage adds to the high half.
  logic                 scale_valid_q1;
  logic [LOW_SUM_W-1:0] re_low_q1;
  logic [LOW_SUM_W-1:0] im_low_q1;
  logic [   HIGH_W-1:0] re_high_q1;
  logic [   HIGH_W-1:0] im_high_q1;
  logic [  EQ_LEAD_W:0] drop_q1;

  // Piece at its place in the full product, the high byte's sign extended
  function automatic logic [SUM_W-1:0] placed(input logic [PIECE_W-1:0] piece, input int slice,
                                              input int part);
    logic [SUM_W-1:0] value;
    value = {{(SUM_W - PIECE_W) {(part == BYTES - 1) && piece[PIECE_W-1]}}, piece};
    return value << (slice * SLICE_W + part * BYTE_W);
  endfunction

  // Both halves in one word, the high half above the low half's sum and carry
  function automatic logic [HIGH_W+LOW_SUM_W-1:0] split_sum(
      input logic [SLICES-1:0][BYTES-1:0][PIECE_W-1:0] pieces, input logic [SUM_W-1:0] rounding);
    logic [   HIGH_W-1:0] high;
    logic [LOW_SUM_W-1:0] low;
    logic [    SUM_W-1:0] value;
    high = rounding[SUM_W-1:LOW_W];
    low  = LOW_SUM_W'(rounding[LOW_W-1:0]);
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int part = 0; part < BYTES; part++) begin
        value = placed(pieces[slice][part], slice, part);
        high += value[SUM_W-1:LOW_W];
        low += LOW_SUM_W'(value[LOW_W-1:0]);
      end
    end
    return {high, low};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_q1 <= 1'b0;
    else scale_valid_q1 <= scale_valid_q0;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q0) begin
      {re_high_q1, re_low_q1} <= split_sum(re_piece_q0, half_q0);
      {im_high_q1, im_low_q1} <= split_sum(im_piece_q0, half_q0);
      drop_q1 <= drop_q0;
    end
  end

  // Correlation times the reciprocal, rounded half up at the bit that the shift will drop
  logic                      scale_valid_q2;
  logic signed [  SUM_W-1:0] re_sum_q2;
  logic signed [  SUM_W-1:0] im_sum_q2;
  logic        [EQ_LEAD_W:0] drop_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid_q2 <= 1'b0;
    else scale_valid_q2 <= scale_valid_q1;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q1) begin
      re_sum_q2 <= {re_high_q1 + HIGH_W'(re_low_q1[LOW_SUM_W-1:LOW_W]), re_low_q1[LOW_W-1:0]};
      im_sum_q2 <= {im_high_q1 + HIGH_W'(im_low_q1[LOW_SUM_W-1:LOW_W]), im_low_q1[LOW_W-1:0]};
      drop_q2   <= drop_q1;
    end
  end

  // Phasor, valid with the sums and held until the next correlation's
  assign out_valid = scale_valid_q2;
  assign out_re    = EQ_STEP_W'(re_sum_q2 >>> drop_q2);
  assign out_im    = EQ_STEP_W'(im_sum_q2 >>> drop_q2);
  assign out_large = mag_large;
  assign out_angle = angle_h;

endmodule
