// Digital gain and NCO derotation of one sample stream.
// A sample is scaled by an unsigned Q4.8 gain and saturated to 12 bits, then multiplied by
// exp(-j 2 pi phase / 2^24), with the phase rounded to 1/1024 of a turn and the sine and cosine
// taken from a quarter-wave table of 2047 sin. Every input is taken in one cycle and the result
// leaves LATENCY cycles later, so callers must drive the inputs from flops.
module blx_gain_derotate
  import blx_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [   IQ_W-1:0] in_sample,
    input  logic [ GAIN_W-1:0] in_gain,
    input  logic [PHASE_W-1:0] in_phase,
    output logic               out_valid,
    output logic [   IQ_W-1:0] out_sample
);

  localparam int LATENCY = 6;

  localparam int PRODUCT_W = SAMPLE_W + GAIN_W + 1;
  localparam int GAIN_PART_W = GAIN_W / 2;
  localparam int PART_PRODUCT_W = SAMPLE_W + GAIN_PART_W;
  localparam int ROUNDED_W = PRODUCT_W - GAIN_FRAC;
  localparam int TABLE_W = 12;
  localparam int ANGLE_W = 10;
  localparam int QUARTER_W = ANGLE_W - 2;
  localparam int ADDR_W = QUARTER_W + 1;
  localparam int ROT_PRODUCT_W = SAMPLE_W + TABLE_W;
  localparam int ROT_SUM_W = ROT_PRODUCT_W + 1;
  localparam int TABLE_HALF_W = TABLE_W / 2;
  localparam int ROT_PART_W = SAMPLE_W + TABLE_HALF_W;
  localparam int ROT_SHIFT = 11;
  localparam int ROT_COPIES = 2;
  localparam int COPY_RE = 0;
  localparam int COPY_IM = 1;
  localparam logic signed [TABLE_W-1:0] SINE_PEAK = 12'sd2047;

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  `include "blx_sine_table.svh"

  // Entry 256 of the quarter wave is the peak, outside the 256-entry table
  function automatic logic signed [TABLE_W-1:0] sine(input logic [ADDR_W-1:0] address);
    return address[QUARTER_W] ? SINE_PEAK : SINE_TABLE[address[QUARTER_W-1:0]];
  endfunction

  // The gain product in its two parts, rounded at 2^-8
  function automatic logic signed [ROUNDED_W-1:0] round_gain(
      input logic signed [PART_PRODUCT_W-1:0] high, input logic signed [PART_PRODUCT_W-1:0] low);
    logic signed [PRODUCT_W-1:0] sum;
    sum = (PRODUCT_W'(high) <<< GAIN_PART_W) + PRODUCT_W'(low) + PRODUCT_W'(1 << (GAIN_FRAC - 1));
    return ROUNDED_W'(sum >>> GAIN_FRAC);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] saturate_gain(
      input logic signed [ROUNDED_W-1:0] rounded);
    if (rounded > ROUNDED_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (rounded < $signed(ROUNDED_W'(SAMPLE_MIN))) begin
      return SAMPLE_MIN;
    end
    return rounded[SAMPLE_W-1:0];
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] saturate_rot(
      input logic signed [ROT_SUM_W-1:0] sum);
    logic signed [ROT_SUM_W-1:0] shifted;
    shifted = sum >>> ROT_SHIFT;
    if (shifted > ROT_SUM_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (shifted < $signed(ROT_SUM_W'(SAMPLE_MIN))) begin
      return SAMPLE_MIN;
    end
    return shifted[SAMPLE_W-1:0];
  endfunction

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  // Stage 1: gain products, split in two, and angle rounding
  logic signed [SAMPLE_W-1:0] sample_re;
  logic signed [SAMPLE_W-1:0] sample_im;
  logic signed [PART_PRODUCT_W-1:0] gain_re_low_s1;
  logic signed [PART_PRODUCT_W-1:0] gain_im_low_s1;
  logic signed [PART_PRODUCT_W-1:0] gain_re_high_s1;
  logic signed [PART_PRODUCT_W-1:0] gain_im_high_s1;
  logic [ANGLE_W-1:0] angle_s1;

  assign sample_re = in_sample[SAMPLE_W-1:0];
  assign sample_im = in_sample[IQ_W-1:SAMPLE_W];

  // Each part is the sum of the sample shifted by every set bit of its gain part, so that no
  // recoding of the gain sits ahead of the adders
  function automatic logic signed [PART_PRODUCT_W-1:0] gain_product(
      input logic signed [SAMPLE_W-1:0] sample, input logic [GAIN_PART_W-1:0] part);
    logic signed [PART_PRODUCT_W-1:0] sum;
    sum = '0;
    for (int bit_index = 0; bit_index < GAIN_PART_W; bit_index++) begin
      sum += part[bit_index] ? PART_PRODUCT_W'(sample) <<< bit_index : '0;
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (in_valid) begin
      gain_re_low_s1 <= gain_product(sample_re, in_gain[GAIN_PART_W-1:0]);
      gain_im_low_s1 <= gain_product(sample_im, in_gain[GAIN_PART_W-1:0]);
      gain_re_high_s1 <= gain_product(sample_re, in_gain[GAIN_W-1:GAIN_PART_W]);
      gain_im_high_s1 <= gain_product(sample_im, in_gain[GAIN_W-1:GAIN_PART_W]);
      angle_s1 <= in_phase[PHASE_W-1-:ANGLE_W] + ANGLE_W'(in_phase[PHASE_W-ANGLE_W-1]);
    end
  end

  // Stage 2: rounded gain products and table addresses
  logic signed [ROUNDED_W-1:0] sample_re_s2;
  logic signed [ROUNDED_W-1:0] sample_im_s2;
  logic [ADDR_W-1:0] cos_addr_s2;
  logic [ADDR_W-1:0] sin_addr_s2;
  logic cos_negate_s2;
  logic sin_negate_s2;
  logic [1:0] quadrant;
  logic [QUARTER_W-1:0] fraction;

  assign quadrant = angle_s1[ANGLE_W-1-:2];
  assign fraction = angle_s1[QUARTER_W-1:0];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      sample_re_s2 <= round_gain(gain_re_high_s1, gain_re_low_s1);
      sample_im_s2 <= round_gain(gain_im_high_s1, gain_im_low_s1);
      cos_addr_s2 <= quadrant[0] ? ADDR_W'(fraction) : ADDR_W'(1 << QUARTER_W) - ADDR_W'(fraction);
      sin_addr_s2 <= quadrant[0] ? ADDR_W'(1 << QUARTER_W) - ADDR_W'(fraction) : ADDR_W'(fraction);
      cos_negate_s2 <= quadrant[0] ^ quadrant[1];
      sin_negate_s2 <= quadrant[1];
    end
  end

  // Stage 3: gain saturation, sine and cosine. Each is registered once for the products of
  // each output component to halve the load on the register.
  (* keep *) logic signed [SAMPLE_W-1:0] sample_re_s3[ROT_COPIES];
  (* keep *) logic signed [SAMPLE_W-1:0] sample_im_s3[ROT_COPIES];
  (* keep *) logic signed [TABLE_W-1:0] cos_s3[ROT_COPIES];
  (* keep *) logic signed [TABLE_W-1:0] sin_s3[ROT_COPIES];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int part = 0; part < ROT_COPIES; part++) begin
        sample_re_s3[part] <= saturate_gain(sample_re_s2);
        sample_im_s3[part] <= saturate_gain(sample_im_s2);
        cos_s3[part] <= cos_negate_s2 ? -sine(cos_addr_s2) : sine(cos_addr_s2);
        sin_s3[part] <= sin_negate_s2 ? -sine(sin_addr_s2) : sine(sin_addr_s2);
      end
    end
  end

  // Stage 4: rotation products, each in two parts of the sine or cosine, which stage 5 adds. Each
  // part is the sum of the sample shifted by every set bit of its half of the table value, the
  // sign bit of the high half taken negative.
  function automatic logic signed [ROT_PART_W-1:0] rot_part(
      input logic signed [SAMPLE_W-1:0] sample, input logic [TABLE_HALF_W-1:0] part,
      input logic high);
    logic signed [ROT_PART_W-1:0] sum;
    sum = (high && part[TABLE_HALF_W-1]) ? -(ROT_PART_W'(sample) <<< (TABLE_HALF_W - 1)) : '0;
    for (int bit_index = 0; bit_index < TABLE_HALF_W - 1; bit_index++) begin
      sum += part[bit_index] ? ROT_PART_W'(sample) <<< bit_index : '0;
    end
    if (!high && part[TABLE_HALF_W-1]) begin
      sum += ROT_PART_W'(sample) <<< (TABLE_HALF_W - 1);
    end
    return sum;
  endfunction

  logic signed [ROT_PART_W-1:0] re_cos_s4[2];
  logic signed [ROT_PART_W-1:0] im_sin_s4[2];
  logic signed [ROT_PART_W-1:0] im_cos_s4[2];
  logic signed [ROT_PART_W-1:0] re_sin_s4[2];

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int half = 0; half < 2; half++) begin
        re_cos_s4[half] <= rot_part(
            sample_re_s3[COPY_RE], cos_s3[COPY_RE][TABLE_HALF_W*half+:TABLE_HALF_W], half == 1
        );
        im_sin_s4[half] <= rot_part(
            sample_im_s3[COPY_RE], sin_s3[COPY_RE][TABLE_HALF_W*half+:TABLE_HALF_W], half == 1
        );
        im_cos_s4[half] <= rot_part(
            sample_im_s3[COPY_IM], cos_s3[COPY_IM][TABLE_HALF_W*half+:TABLE_HALF_W], half == 1
        );
        re_sin_s4[half] <= rot_part(
            sample_re_s3[COPY_IM], sin_s3[COPY_IM][TABLE_HALF_W*half+:TABLE_HALF_W], half == 1
        );
      end
    end
  end

  // Stage 5: rotation sums with the rounding constant
  logic signed [ROT_SUM_W-1:0] rot_re_s5;
  logic signed [ROT_SUM_W-1:0] rot_im_s5;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      rot_re_s5 <= (ROT_SUM_W'(re_cos_s4[1]) <<< TABLE_HALF_W) + ROT_SUM_W'(re_cos_s4[0]) +
          (ROT_SUM_W'(im_sin_s4[1]) <<< TABLE_HALF_W) + ROT_SUM_W'(im_sin_s4[0]) +
          ROT_SUM_W'(1 << (ROT_SHIFT - 1));
      rot_im_s5 <= (ROT_SUM_W'(im_cos_s4[1]) <<< TABLE_HALF_W) + ROT_SUM_W'(im_cos_s4[0]) -
          (ROT_SUM_W'(re_sin_s4[1]) <<< TABLE_HALF_W) - ROT_SUM_W'(re_sin_s4[0]) +
          ROT_SUM_W'(1 << (ROT_SHIFT - 1));
    end
  end

  // Stage 6: output saturation
  logic signed [SAMPLE_W-1:0] out_re_s6;
  logic signed [SAMPLE_W-1:0] out_im_s6;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      out_re_s6 <= saturate_rot(rot_re_s5);
      out_im_s6 <= saturate_rot(rot_im_s5);
    end
  end

  assign out_sample = {out_im_s6, out_re_s6};

endmodule
