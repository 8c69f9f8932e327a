// Captures the null power sum and the pilot LS values of each antenna symbol from its twelve estimation
// beats. The exponent beat follows the same three stages as a marker and takes the symbol closed last.
module blx_eq_capture
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     fft_est_valid,
    input blx_raw_bin_t             fft_est_bin,
    input logic                     fft_exp_valid,
    input logic                     fft_exp_antenna,
    input logic         [EXP_W-1:0] fft_exp,
    input blx_fft_job_t             fft_exp_job,

    output logic            cap_prep_valid,
    output blx_eq_capture_t cap_prep_symbol
);

  // Each component x is split into a signed high half and an unsigned low half of HALF_W bits, and
  // its square is taken as x^2 = high^2 2^(2 HALF_W) + high low 2^(HALF_W + 1) + low^2. Each of the
  // three parts is summed over the null bins on its own, and the parts are joined when the symbol
  // is handed over.
  localparam int HALF_W = 9;
  localparam int TOP_W = RAW_BIN_W - HALF_W;
  localparam int LOW_SQUARE_W = 2 * HALF_W;
  localparam int CROSS_W = TOP_W + HALF_W;
  localparam int HIGH_SQUARE_W = 2 * TOP_W;
  localparam int SUM_GROWTH = $clog2(2 * NUM_NULLS);
  localparam int LOW_SUM_W = LOW_SQUARE_W + SUM_GROWTH;
  localparam int CROSS_SUM_W = CROSS_W + SUM_GROWTH;
  localparam int HIGH_SUM_W = HIGH_SQUARE_W + SUM_GROWTH;
  localparam int CROSS_SHIFT = HALF_W + 1;
  localparam int HIGH_SHIFT = 2 * HALF_W;

  typedef enum logic [1:0] {
    KIND_OTHER = 2'd0,
    KIND_NULL  = 2'd1,
    KIND_PILOT = 2'd2
  } bin_kind_e;

  // Input registers, with three copies of each component. Each half of a copy is an operand of one
  // part of the square.
  localparam int COPIES = 3;

  logic                                     est_valid_r1;
  blx_raw_bin_t                             est_bin_r1;
  (* keep *)logic         [COPIES-1:0][RAW_BIN_W-1:0] est_re_r1;
  (* keep *)logic         [COPIES-1:0][RAW_BIN_W-1:0] est_im_r1;
  logic                                     marker_r1;
  logic         [ EXP_W-1:0]                exp_r1;
  logic                                     antenna_r1;
  blx_fft_job_t                             job_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_r1 <= 1'b0;
      marker_r1    <= 1'b0;
    end else begin
      est_valid_r1 <= fft_est_valid;
      marker_r1    <= fft_exp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_est_valid) begin
      est_bin_r1 <= fft_est_bin;
      est_re_r1  <= {COPIES{fft_est_bin.re}};
      est_im_r1  <= {COPIES{fft_est_bin.im}};
    end
    if (fft_exp_valid) begin
      exp_r1     <= fft_exp;
      antenna_r1 <= fft_exp_antenna;
      job_r1     <= fft_exp_job;
    end
  end

  // Bin classification
  bin_kind_e       kind_r1;
  logic      [1:0] pilot_index_r1;

  always_comb begin
    kind_r1        = KIND_OTHER;
    pilot_index_r1 = 2'd0;
    case ($signed(
        est_bin_r1.bin
    ))
      -5'sd16, -5'sd15, -5'sd14, -5'sd13, 5'sd0, 5'sd13, 5'sd14, 5'sd15: kind_r1 = KIND_NULL;
      -5'sd11: begin
        kind_r1        = KIND_PILOT;
        pilot_index_r1 = 2'd0;
      end
      -5'sd4: begin
        kind_r1        = KIND_PILOT;
        pilot_index_r1 = 2'd1;
      end
      5'sd4: begin
        kind_r1        = KIND_PILOT;
        pilot_index_r1 = 2'd2;
      end
      5'sd11: begin
        kind_r1        = KIND_PILOT;
        pilot_index_r1 = 2'd3;
      end
      default:                                                           kind_r1 = KIND_OTHER;
    endcase
  end

  // Square parts and pilot sign
  function automatic logic [LOW_SQUARE_W-1:0] low_square(input logic [HALF_W-1:0] value,
                                                         input logic [HALF_W-1:0] operand);
    return value * operand;
  endfunction

  function automatic logic signed [CROSS_W-1:0] cross_part(input logic signed [TOP_W-1:0] value,
                                                           input logic [HALF_W-1:0] operand);
    return value * $signed({1'b0, operand});
  endfunction

  function automatic logic [HIGH_SQUARE_W-1:0] high_square(input logic signed [TOP_W-1:0] value,
                                                           input logic signed [TOP_W-1:0] operand);
    return value * operand;
  endfunction

  logic                             null_r2;
  logic                             pilot_r2;
  logic         [              1:0] pilot_index_r2;
  logic         [ LOW_SQUARE_W-1:0] low_re_r2;
  logic         [ LOW_SQUARE_W-1:0] low_im_r2;
  logic signed  [      CROSS_W-1:0] cross_re_r2;
  logic signed  [      CROSS_W-1:0] cross_im_r2;
  logic         [HIGH_SQUARE_W-1:0] high_re_r2;
  logic         [HIGH_SQUARE_W-1:0] high_im_r2;
  blx_eq_ls_t                       ls_r2;
  logic                             marker_r2;
  logic         [        EXP_W-1:0] exp_r2;
  logic                             antenna_r2;
  blx_fft_job_t                     job_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      null_r2   <= 1'b0;
      pilot_r2  <= 1'b0;
      marker_r2 <= 1'b0;
    end else begin
      null_r2   <= est_valid_r1 && (kind_r1 == KIND_NULL);
      pilot_r2  <= est_valid_r1 && (kind_r1 == KIND_PILOT);
      marker_r2 <= marker_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid_r1) begin
      pilot_index_r2 <= pilot_index_r1;
      low_re_r2 <= low_square(est_re_r1[0][HALF_W-1:0], est_re_r1[1][HALF_W-1:0]);
      low_im_r2 <= low_square(est_im_r1[0][HALF_W-1:0], est_im_r1[1][HALF_W-1:0]);
      cross_re_r2 <= cross_part(est_re_r1[0][RAW_BIN_W-1:HALF_W], est_re_r1[2][HALF_W-1:0]);
      cross_im_r2 <= cross_part(est_im_r1[0][RAW_BIN_W-1:HALF_W], est_im_r1[2][HALF_W-1:0]);
      high_re_r2 <= high_square(est_re_r1[1][RAW_BIN_W-1:HALF_W], est_re_r1[2][RAW_BIN_W-1:HALF_W]);
      high_im_r2 <= high_square(est_im_r1[1][RAW_BIN_W-1:HALF_W], est_im_r1[2][RAW_BIN_W-1:HALF_W]);
      // The pilot at bin 11 carries -1
      if (pilot_index_r1 == 2'd3) begin
        ls_r2.re <= -EQ_LS_W'(est_bin_r1.re);
        ls_r2.im <= -EQ_LS_W'(est_bin_r1.im);
      end else begin
        ls_r2.re <= EQ_LS_W'(est_bin_r1.re);
        ls_r2.im <= EQ_LS_W'(est_bin_r1.im);
      end
    end
    if (marker_r1) begin
      exp_r2     <= exp_r1;
      antenna_r2 <= antenna_r1;
      job_r2     <= job_r1;
    end
  end

  // Count the beats until the twelfth
  // The next symbol's first beats can leave the core before this symbol's exponent beat, so symbols are
  // told apart by counting beats rather than by the marker. The closing beat is known a cycle ahead
  // and registered, and a stage later again in one copy for each group of its loads.
  localparam int EST_BEATS = NUM_NULLS + NUM_PILOTS;
  localparam int BEAT_COUNT_W = $clog2(EST_BEATS);

  logic                    beat_r1;
  logic                    beat_r2;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic [BEAT_COUNT_W-1:0] count_after;
  logic                    close_next;
  logic                    close_r2;
  (* keep *)logic                    close_ls_r3;
  (* keep *)logic                    close_hand_r3;
  // Closing beat at the third stage, only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    close_now;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_r1     = est_valid_r1 && (kind_r1 != KIND_OTHER);
  assign beat_r2     = null_r2 || pilot_r2;
  assign count_after = !beat_r2 ? beat_count : close_r2 ? '0 : beat_count + 1'b1;
  assign close_next  = beat_r1 && (count_after == BEAT_COUNT_W'(EST_BEATS - 1));
  assign close_now   = close_hand_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count    <= '0;
      close_r2      <= 1'b0;
      close_ls_r3   <= 1'b0;
      close_hand_r3 <= 1'b0;
    end else begin
      close_r2      <= close_next;
      close_ls_r3   <= close_r2;
      close_hand_r3 <= close_r2;
      if (beat_r2) beat_count <= count_after;
    end
  end

  // Null power in three parts, each summed over the null bins of the symbol. A closed symbol's sums
  // are held until its marker, which comes at least a cycle later and before the next symbol closes.
  logic        [  LOW_SUM_W-1:0] low_sum;
  logic signed [CROSS_SUM_W-1:0] cross_sum;
  logic        [ HIGH_SUM_W-1:0] high_sum;
  logic        [  LOW_SUM_W-1:0] low_next;
  logic signed [CROSS_SUM_W-1:0] cross_next;
  logic        [ HIGH_SUM_W-1:0] high_next;
  logic        [  LOW_SUM_W-1:0] closed_low;
  logic signed [CROSS_SUM_W-1:0] closed_cross;
  logic        [ HIGH_SUM_W-1:0] closed_high;

  assign low_next   = low_sum + LOW_SUM_W'(low_re_r2) + LOW_SUM_W'(low_im_r2);
  assign cross_next = cross_sum + CROSS_SUM_W'(cross_re_r2) + CROSS_SUM_W'(cross_im_r2);
  assign high_next  = high_sum + HIGH_SUM_W'(high_re_r2) + HIGH_SUM_W'(high_im_r2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_sum   <= '0;
      cross_sum <= '0;
      high_sum  <= '0;
    end else if (null_r2 || close_r2) begin
      low_sum   <= close_r2 ? '0 : low_next;
      cross_sum <= close_r2 ? '0 : cross_next;
      high_sum  <= close_r2 ? '0 : high_next;
    end
  end

  always_ff @(posedge clk) begin
    if (close_r2) begin
      closed_low   <= null_r2 ? low_next : low_sum;
      closed_cross <= null_r2 ? cross_next : cross_sum;
      closed_high  <= null_r2 ? high_next : high_sum;
    end
  end

  // Pilot LS values, collected until the twelfth beat
  logic                     pilot_r3;
  logic         [      1:0] pilot_index_r3;
  blx_eq_ls_t               ls_r3;
  logic                     marker_r3;
  logic         [EXP_W-1:0] exp_r3;
  logic                     antenna_r3;
  blx_fft_job_t             job_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_r3  <= 1'b0;
      marker_r3 <= 1'b0;
    end else begin
      pilot_r3  <= pilot_r2;
      marker_r3 <= marker_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (pilot_r2) begin
      pilot_index_r3 <= pilot_index_r2;
      ls_r3          <= ls_r2;
    end
    if (marker_r2) begin
      exp_r3     <= exp_r2;
      antenna_r3 <= antenna_r2;
      job_r3     <= job_r2;
    end
  end

  blx_eq_ls_t [NUM_PILOTS-1:0] ls_acc;
  blx_eq_ls_t [NUM_PILOTS-1:0] ls_next;
  blx_eq_ls_t [NUM_PILOTS-1:0] closed_ls;

  always_comb begin
    ls_next = ls_acc;
    if (pilot_r3) ls_next[pilot_index_r3] = ls_r3;
  end

  always_ff @(posedge clk) begin
    if (pilot_r3) ls_acc <= ls_next;
    if (close_ls_r3) closed_ls <= ls_next;
  end

  // Sum of the null power parts at their places
  logic [EQ_NOISE_W-1:0] noise_sum;

  assign noise_sum = (EQ_NOISE_W'(closed_high) << HIGH_SHIFT) +
      EQ_NOISE_W'(EQ_NOISE_W'(closed_cross) << CROSS_SHIFT) + EQ_NOISE_W'(closed_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_prep_valid <= 1'b0;
    else cap_prep_valid <= marker_r3;
  end

  // Hand the closed symbol over at the marker, also when it closes in the same cycle
  always_ff @(posedge clk) begin
    if (marker_r3) begin
      cap_prep_symbol.noise_sum <= noise_sum;
      cap_prep_symbol.ls        <= close_hand_r3 ? ls_next : closed_ls;
      cap_prep_symbol.bin_exp   <= exp_r3;
      cap_prep_symbol.antenna   <= antenna_r3;
      cap_prep_symbol.job       <= job_r3;
    end
  end

endmodule
