// Bit-exact CORDIC vectoring model, written from the shared-blocks specification
package cordic_model_pkg;

  localparam int XY_GUARD_W = 4;
  localparam int ANGLE_GUARD_W = 4;
  localparam int GAIN_FRAC = 18;
  localparam real PI = 3.14159265358979323846;

  class cordic_model;
    int in_w;
    int angle_w;
    int stages;
    longint atan_step[];
    longint gain_inverse;

    function new(int in_w, int angle_w, int stages);
      real gain;
      longint table_entry;
      int z_w;
      this.in_w = in_w;
      this.angle_w = angle_w;
      this.stages = stages;
      z_w = angle_w + ANGLE_GUARD_W;
      atan_step = new[stages];
      gain = 1.0;
      for (int i = 0; i < stages; i++) begin
        table_entry = longint'($atan(2.0 ** (-i)) / (2.0 * PI) * (2.0 ** 32));
        atan_step[i] = (table_entry + (longint'(1) << (31 - z_w))) >>> (32 - z_w);
        gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
      end
      gain_inverse = longint'((2.0 ** GAIN_FRAC) / gain);
    endfunction

    function automatic longint floor_shift(longint value, int shift);
      return value >>> shift;
    endfunction

    function automatic void compute(input longint in_x, input longint in_y,
                                    output longint magnitude, output longint angle);
      longint x;
      longint y;
      longint z;
      longint next_x;
      longint z_modulus;
      longint quarter;
      z_modulus = longint'(1) << (angle_w + ANGLE_GUARD_W);
      quarter   = z_modulus / 4;
      if (in_x >= 0) begin
        x = in_x;
        y = in_y;
        z = 0;
      end else if (in_y >= 0) begin
        x = in_y;
        y = -in_x;
        z = quarter;
      end else begin
        x = -in_y;
        y = in_x;
        z = -quarter;
      end
      x = x * (1 << XY_GUARD_W);
      y = y * (1 << XY_GUARD_W);
      for (int i = 0; i < stages; i++) begin
        if (y < 0) begin
          next_x = x - floor_shift(y, i);
          y = y + floor_shift(x, i);
          z = z - atan_step[i];
        end else begin
          next_x = x + floor_shift(y, i);
          y = y - floor_shift(x, i);
          z = z + atan_step[i];
        end
        x = next_x;
      end
      magnitude = floor_shift(x * gain_inverse + (longint'(1) << (GAIN_FRAC + XY_GUARD_W - 1)),
                              GAIN_FRAC + XY_GUARD_W);
      // Round, then wrap into the signed output range
      angle = floor_shift(z + (1 << (ANGLE_GUARD_W - 1)), ANGLE_GUARD_W);
      angle = ((angle % (longint'(1) << angle_w)) + (longint'(1) << angle_w)) % (longint'(1) << angle_w);
      if (angle >= (longint'(1) << (angle_w - 1))) begin
        angle = angle - (longint'(1) << angle_w);
      end
    endfunction
  endclass

endpackage
