// blx_cordic_vec against the bit-exact model and against floating-point atan2 and hypot
module tb_common_cordic_vec;

  import cordic_model_pkg::*;

  localparam int IN_W = 18;
  localparam int ANGLE_W = 16;
  localparam int STAGES = 14;
  localparam int LATENCY = STAGES + 3;
  localparam int NUM_VECTORS = 20000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam longint MAX_IN = (longint'(1) << (IN_W - 1)) - 1;
  localparam longint MIN_IN = -(longint'(1) << (IN_W - 1));

  typedef struct {
    longint x;
    longint y;
    longint cycle;
  } vector_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic signed [IN_W-1:0] in_x;
  logic signed [IN_W-1:0] in_y;
  logic out_valid;
  logic [IN_W:0] out_mag;
  logic signed [ANGLE_W-1:0] out_angle;

  vector_t pending[$];
  cordic_model model;
  longint cycle;
  int errors;
  int checks;
  int sent;
  real worst_angle_error;
  real worst_mag_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  blx_cordic_vec #(
      .IN_W   (IN_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (STAGES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .out_valid(out_valid),
      .out_mag  (out_mag),
      .out_angle(out_angle)
  );

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic longint pick_component(int kind);
    case (kind)
      0: return MAX_IN;
      1: return MIN_IN;
      2: return 0;
      3: return longint'($urandom_range(0, 2)) - 1;
      4: return longint'($urandom_range(0, 4095)) - 2048;
      default: return longint'($urandom_range(0, (1 << IN_W) - 1)) + MIN_IN;
    endcase
  endfunction

  // Stimulus: corners, small vectors and full-scale random ones, with gaps and bursts
  initial begin
    longint x;
    longint y;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_x = '0;
    in_y = '0;
    sent = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (sent < NUM_VECTORS) begin
      @(negedge clk);
      in_valid = $urandom_range(0, 3) != 0;
      if (sent < 36) begin
        x = pick_component(sent % 6);
        y = pick_component(sent / 6);
      end else begin
        x = pick_component($urandom_range(0, 9));
        y = pick_component($urandom_range(0, 9));
      end
      in_x = IN_W'(x);
      in_y = IN_W'(y);
      if (in_valid) begin
        sent++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  end

  // Reference and checks
  initial begin
    vector_t vector;
    longint expected_mag;
    longint expected_angle;
    real exact_angle;
    real exact_mag;
    real angle_error;
    model = new(IN_W, ANGLE_W, STAGES);
    cycle = 0;
    errors = 0;
    checks = 0;
    worst_angle_error = 0.0;
    worst_mag_error = 0.0;
    forever begin
      @(posedge clk);
      cycle++;
      if (rst_n && out_valid) begin
        if (pending.size() == 0) begin
          errors++;
          $error("result without input");
        end else begin
          vector = pending.pop_front();
          model.compute(vector.x, vector.y, expected_mag, expected_angle);
          checks++;
          if (cycle - vector.cycle != LATENCY) begin
            errors++;
            $error("latency %0d, expected %0d", cycle - vector.cycle, LATENCY);
          end
          if (out_mag !== (IN_W + 1)'(expected_mag) || out_angle !== ANGLE_W'(expected_angle)) begin
            errors++;
            $error("(%0d, %0d): mag %0d angle %0d, model %0d %0d", vector.x, vector.y, out_mag,
                   out_angle, expected_mag, expected_angle);
          end
          // Floating-point sanity, so the model cannot drift from the mathematics
          exact_mag = $sqrt(real'(vector.x) * real'(vector.x) + real'(vector.y) * real'(vector.y));
          if (abs_real(real'(out_mag) - exact_mag) > 2.0 + exact_mag * 1.0e-4) begin
            errors++;
            $error("(%0d, %0d): magnitude %0d, exact %f", vector.x, vector.y, out_mag, exact_mag);
          end
          if (abs_real(real'(out_mag) - exact_mag) > worst_mag_error) begin
            worst_mag_error = abs_real(real'(out_mag) - exact_mag);
          end
          if (exact_mag > 1000.0) begin
            exact_angle = $atan2(real'(vector.y), real'(vector.x)) / (2.0 * PI) * 65536.0;
            angle_error = real'(out_angle) - exact_angle;
            if (angle_error > 32768.0) angle_error -= 65536.0;
            if (angle_error < -32768.0) angle_error += 65536.0;
            if (abs_real(angle_error) > 3.0) begin
              errors++;
              $error("(%0d, %0d): angle %0d, exact %f", vector.x, vector.y, out_angle, exact_angle);
            end
            if (abs_real(angle_error) > worst_angle_error) begin
              worst_angle_error = abs_real(angle_error);
            end
          end
        end
      end
      if (rst_n && in_valid) begin
        vector.x = longint'(in_x);
        vector.y = longint'(in_y);
        vector.cycle = cycle;
        pending.push_back(vector);
      end
      if (checks == NUM_VECTORS) begin
        break;
      end
    end
    repeat (LATENCY + 2) @(posedge clk);
    $display("%0d results checked, %0d errors, worst angle error %f LSB, worst magnitude error %f",
             checks, errors, worst_angle_error, worst_mag_error);
    if (errors == 0 && pending.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
