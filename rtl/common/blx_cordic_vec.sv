// Pipelined CORDIC in vectoring mode: magnitude and angle of (in_x, in_y).
// A first stage folds the vector into the right half plane by a quarter turn, then each of STAGES
// stages performs one shift-and-add micro-rotation that drives y towards zero while the angle
// accumulates the table arctangents. Two last stages scale x by 1/K and round both outputs.
// A result leaves exactly LATENCY cycles after its input, with no stall.
module blx_cordic_vec #(
    parameter int IN_W = 18,
    parameter int ANGLE_W = 16,
    parameter int STAGES = 14
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_x,
    input  logic signed [   IN_W-1:0] in_y,
    output logic                      out_valid,
    output logic        [     IN_W:0] out_mag,
    output logic signed [ANGLE_W-1:0] out_angle
);

  `include "blx_cordic_table.svh"

  localparam int LATENCY = STAGES + 3;
  localparam int XY_GUARD_W = 4;
  localparam int XY_W = IN_W + 2 + XY_GUARD_W;
  localparam int ANGLE_GUARD_W = 4;
  localparam int Z_W = ANGLE_W + ANGLE_GUARD_W;
  localparam int PRODUCT_W = XY_W - 1 + CORDIC_GAIN_FRAC;
  localparam int MAG_SHIFT = CORDIC_GAIN_FRAC + XY_GUARD_W;
  localparam logic [Z_W-1:0] QUARTER_TURN = Z_W'(1) << (Z_W - 2);
  localparam logic [CORDIC_GAIN_FRAC-1:0] GAIN_INV = CORDIC_GAIN_INV[STAGES-1];
  localparam int GAIN_LOW_W = CORDIC_GAIN_FRAC / 2;
  localparam int GAIN_HIGH_W = CORDIC_GAIN_FRAC - GAIN_LOW_W;
  localparam logic [GAIN_LOW_W-1:0] GAIN_INV_LOW = GAIN_INV[GAIN_LOW_W-1:0];
  localparam logic [GAIN_HIGH_W-1:0] GAIN_INV_HIGH = GAIN_INV[CORDIC_GAIN_FRAC-1:GAIN_LOW_W];

  // Table entry i rounded to Z_W bits
  function automatic logic [Z_W-1:0] atan_step(input logic [4:0] index);
    logic [CORDIC_ATAN_W:0] rounded;
    rounded = {1'b0, CORDIC_ATAN[index]} + ((CORDIC_ATAN_W + 1)'(1) << (CORDIC_ATAN_W - Z_W - 1));
    return Z_W'(rounded >> (CORDIC_ATAN_W - Z_W));
  endfunction

  // Bits below the top i + 1 of a word
  function automatic logic [XY_W-1:0] low_mask(input int shift);
    return (shift >= XY_W - 1) ? '0 : (XY_W'(1) << (XY_W - 1 - shift)) - 1'b1;
  endfunction

  logic [LATENCY-1:0] valid_q;

  logic signed [XY_W-1:0] x_q[STAGES+1];
  logic signed [XY_W-1:0] y_q[STAGES+1];
  logic signed [Z_W-1:0] z_q[STAGES+1];

  // Pre-rotation
  logic signed [IN_W:0] x_pre;
  logic signed [IN_W:0] y_pre;
  logic signed [Z_W-1:0] z_pre;

  always_comb begin
    if (!in_x[IN_W-1]) begin
      x_pre = (IN_W + 1)'(in_x);
      y_pre = (IN_W + 1)'(in_y);
      z_pre = '0;
    end else if (!in_y[IN_W-1]) begin
      x_pre = (IN_W + 1)'(in_y);
      y_pre = -(IN_W + 1)'(in_x);
      z_pre = QUARTER_TURN;
    end else begin
      x_pre = -(IN_W + 1)'(in_y);
      y_pre = (IN_W + 1)'(in_x);
      z_pre = -QUARTER_TURN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_q[0] <= XY_W'(x_pre) <<< XY_GUARD_W;
      y_q[0] <= XY_W'(y_pre) <<< XY_GUARD_W;
      z_q[0] <= z_pre;
    end
  end

  // Micro-rotations
  // Each add reads the stage's direction (the sign of y) from its own register copy, written
  // beside y, so that the sign bit does not drive all three adds ahead of their carry chains. The
  // y add has a second copy for its low bits, where its chain starts. The copies are kept, or
  // synthesis would merge them again.
  typedef struct packed {
    logic x;
    logic y_low;
    logic y_high;
    logic z;
  } rotate_t;

  localparam int ROTATE_COPIES = $bits(rotate_t);
  localparam int Y_LOW_W = 6;

  (* keep *) rotate_t [STAGES-1:0] rotate_q;

  // y_pre has the sign of in_y in all three cases of the pre-rotation
  always_ff @(posedge clk) begin
    if (in_valid) begin
      rotate_q[0] <= {ROTATE_COPIES{in_y[IN_W-1]}};
    end
  end

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    localparam logic [Z_W-1:0] ATAN = atan_step(5'(i));
    localparam logic [XY_W-1:0] LOW_MASK = low_mask(i);

    logic [XY_W-1:0] x_step;
    logic [XY_W-1:0] y_step;
    logic [Z_W-1:0] z_step;
    logic signed [XY_W-1:0] y_next;

    // A subtraction adds the inverted step with a carry in. The shifted y has the sign of the
    // direction, so its top i + 1 bits cancel and are left out of the x add.
    assign x_step = ((y_q[i] >>> i) ^ {XY_W{rotate_q[i].x}}) & LOW_MASK;
    assign y_step = (x_q[i] >>> i) ^ {{(XY_W - Y_LOW_W){!rotate_q[i].y_high}},
                                      {Y_LOW_W{!rotate_q[i].y_low}}};
    assign z_step = ATAN ^ {Z_W{rotate_q[i].z}};
    assign y_next = y_q[i] + y_step + XY_W'(!rotate_q[i].y_low);

    always_ff @(posedge clk) begin
      if (valid_q[i]) begin
        x_q[i+1] <= x_q[i] + x_step + XY_W'(rotate_q[i].x);
        y_q[i+1] <= y_next;
        z_q[i+1] <= z_q[i] + z_step + Z_W'(rotate_q[i].z);
      end
    end

    // Direction of the next stage
    if (i < STAGES - 1) begin : g_rotate
      always_ff @(posedge clk) begin
        if (valid_q[i]) begin
          rotate_q[i+1] <= {ROTATE_COPIES{y_next[XY_W-1]}};
        end
      end
    end
  end

  // Gain compensation. The product by 1/K is taken in two halves of the constant, which the
  // rounding stage adds, because the whole product does not fit in one cycle.
  logic [PRODUCT_W-1:0] product_low_q;
  logic [PRODUCT_W-1:0] product_high_q;
  logic signed [Z_W-1:0] z_gain_q;

  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      product_low_q  <= PRODUCT_W'(x_q[STAGES][XY_W-2:0]) * PRODUCT_W'(GAIN_INV_LOW);
      product_high_q <= PRODUCT_W'(x_q[STAGES][XY_W-2:0]) * PRODUCT_W'(GAIN_INV_HIGH);
      z_gain_q       <= z_q[STAGES];
    end
  end

  // Rounding
  logic [PRODUCT_W-1:0] mag_rounded;
  logic [Z_W-1:0] angle_rounded;

  assign mag_rounded = (product_high_q << GAIN_LOW_W) + product_low_q +
      (PRODUCT_W'(1) << (MAG_SHIFT - 1));
  assign angle_rounded = z_gain_q + (Z_W'(1) << (ANGLE_GUARD_W - 1));

  always_ff @(posedge clk) begin
    if (valid_q[STAGES+1]) begin
      out_mag   <= (IN_W + 1)'(mag_rounded >> MAG_SHIFT);
      out_angle <= ANGLE_W'(angle_rounded >> ANGLE_GUARD_W);
    end
  end

  assign out_valid = valid_q[LATENCY-1];

endmodule
