// Gain and derotation block against a model of its stated arithmetic
module tb_gain_derotate;
  import blx_pkg::*;

  localparam int LATENCY = 6;
  localparam int RANDOM_SAMPLES = 60000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam real PI = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic in_valid;
  logic [IQ_W-1:0] in_sample;
  logic [GAIN_W-1:0] in_gain;
  logic [PHASE_W-1:0] in_phase;
  logic out_valid;
  logic [IQ_W-1:0] out_sample;

  blx_gain_derotate u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_sample (in_sample),
      .in_gain   (in_gain),
      .in_phase  (in_phase),
      .out_valid (out_valid),
      .out_sample(out_sample)
  );

  // Model
  function automatic longint saturate12(longint value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return value;
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint q = value / divisor;
    if ((value % divisor != 0) && (value < 0)) q--;
    return q;
  endfunction

  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function automatic logic [IQ_W-1:0] model(logic [IQ_W-1:0] sample, logic [GAIN_W-1:0] gain,
                                            logic [PHASE_W-1:0] phase);
    longint x_re, x_im, g_re, g_im, c, s, angle, y_re, y_im;
    x_re = longint'($signed(sample[11:0]));
    x_im = longint'($signed(sample[23:12]));
    g_re = saturate12(floor_div(x_re * longint'(gain) + 128, 256));
    g_im = saturate12(floor_div(x_im * longint'(gain) + 128, 256));
    angle = ((longint'(phase) >> 14) + ((longint'(phase) >> 13) & 1)) % 1024;
    c = round_half_up(2047.0 * $cos(2.0 * PI * real'(angle) / 1024.0));
    s = round_half_up(2047.0 * $sin(2.0 * PI * real'(angle) / 1024.0));
    y_re = saturate12(floor_div(g_re * c + g_im * s + 1024, 2048));
    y_im = saturate12(floor_div(g_im * c - g_re * s + 1024, 2048));
    return {12'(y_im), 12'(y_re)};
  endfunction

  // Stimulus, one entry per cycle
  typedef struct {
    bit valid;
    logic [IQ_W-1:0] sample;
    logic [GAIN_W-1:0] gain;
    logic [PHASE_W-1:0] phase;
  } beat_t;

  typedef struct {
    logic [IQ_W-1:0] value;
    int cycle;
  } expect_t;

  beat_t stimulus[$];
  expect_t expected[$];
  int cycle = 0;
  int checked = 0;
  int errors = 0;
  int saturated = 0;
  int pushed = 0;

  always @(posedge clk) begin
    beat_t   beat;
    expect_t item;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (stimulus.size() > 0 && rst_n) begin
      beat = stimulus.pop_front();
      in_valid  <= beat.valid;
      in_sample <= beat.sample;
      in_gain   <= beat.gain;
      in_phase  <= beat.phase;
      if (beat.valid) begin
        item.value = model(beat.sample, beat.gain, beat.phase);
        item.cycle = cycle + 1 + LATENCY;
        expected.push_back(item);
      end
    end else begin
      in_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    expect_t item;
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("output with nothing expected");
        errors++;
      end else begin
        item = expected.pop_front();
        if (item.cycle != cycle) begin
          $error("latency: output in cycle %0d, expected %0d", cycle, item.cycle);
          errors++;
        end
        if (out_sample !== item.value) begin
          $error("got (%0d, %0d), model (%0d, %0d)", $signed(out_sample[11:0]),
                 $signed(out_sample[23:12]), $signed(item.value[11:0]), $signed(item.value[23:12]));
          errors++;
        end
        if (item.value[11:0] == 12'h7ff || item.value[11:0] == 12'h800) saturated++;
        checked++;
      end
    end
  end

  task automatic push(bit valid, logic [IQ_W-1:0] sample, logic [GAIN_W-1:0] gain,
                      logic [PHASE_W-1:0] phase);
    beat_t beat;
    beat.valid  = valid;
    beat.sample = sample;
    beat.gain   = gain;
    beat.phase  = phase;
    stimulus.push_back(beat);
    if (valid) pushed++;
  endtask

  function automatic logic [11:0] edge_value(int pick);
    case (pick)
      0: return 12'h7ff;
      1: return 12'h800;
      2: return 12'h801;
      3: return 12'h000;
      4: return 12'h001;
      5: return 12'hfff;
      default: return 12'($urandom());
    endcase
  endfunction

  initial begin
    in_valid  = 1'b0;
    in_sample = '0;
    in_gain   = '0;
    in_phase  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Every rounded angle, full-scale corner samples, unity gain
    for (int angle = 0; angle < 1024; angle++) begin
      for (int corner = 0; corner < 4; corner++) begin
        push(1'b1, {(corner[1] ? 12'h800 : 12'h7ff), (corner[0] ? 12'h800 : 12'h7ff)}, 12'd256,
             PHASE_W'(angle << 14));
      end
    end

    // Angle rounding: just below and at the half step, and the wrap at the top
    for (int angle = 0; angle < 1024; angle += 37) begin
      push(1'b1, {12'd1000, 12'h900}, 12'd256, PHASE_W'((angle << 14) + 24'h1fff));
      push(1'b1, {12'd1000, 12'h900}, 12'd256, PHASE_W'((angle << 14) + 24'h2000));
    end
    push(1'b1, {12'h321, 12'h654}, 12'd256, 24'hffe000);
    push(1'b1, {12'h321, 12'h654}, 12'd256, 24'hffffff);

    // Gain corners: zero, unity, largest, rounding halves
    for (int pick = 0; pick < 7; pick++) begin
      push(1'b1, {edge_value(pick), edge_value(6 - pick)}, 12'd0, 24'd0);
      push(1'b1, {edge_value(pick), edge_value(6 - pick)}, 12'd256, 24'd0);
      push(1'b1, {edge_value(pick), edge_value(6 - pick)}, 12'hfff, 24'h200000);
      push(1'b1, {12'd1, 12'hfff}, 12'd128, 24'd0);
      push(1'b1, {12'd3, 12'hffd}, 12'd128, 24'd0);
    end

    // Random traffic with bubbles
    for (int n = 0; n < RANDOM_SAMPLES; n++) begin
      automatic int pick = $urandom_range(0, 15);
      automatic logic [GAIN_W-1:0] gain;
      gain = (pick < 4) ? 12'($urandom_range(200, 320)) : (pick < 6) ? 12'hfff : 12'($urandom());
      push(($urandom_range(0, 3) != 0), {
           edge_value($urandom_range(0, 12)), edge_value($urandom_range(0, 12))}, gain,
           PHASE_W'($urandom()));
      if (stimulus.size() > 256) @(posedge clk);
    end

    while (stimulus.size() > 0) @(posedge clk);
    repeat (LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d samples never came out", expected.size());
      errors++;
    end
    $display("checked %0d of %0d samples, %0d with a saturated real part", checked, pushed,
             saturated);
    if (errors == 0 && checked == pushed) $display("TEST PASSED");
    $finish;
  end

endmodule
