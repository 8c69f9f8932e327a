// Common-phase correlation and pilot SNR of each job.
// One complex multiplier walks the four pilots of an antenna symbol, correlating the new LS values with
// the previous symbol's LS values, turned for a window move, and summing their power. In the diversity
// build antenna A's results wait for B's.
module blx_eq_cpe
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                            prep_cpe_valid,
    input blx_eq_ls_t     [NUM_PILOTS-1:0] prep_cpe_ls,
    input blx_eq_ref_t    [NUM_PILOTS-1:0] prep_cpe_ref,
    input logic           [EQ_RECIP_W-1:0] prep_cpe_recip,
    input logic           [ EQ_LEAD_W-1:0] prep_cpe_lead,
    input logic                            prep_cpe_antenna,
    // Whether the job follows its predecessor only matters to the common phase step
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_eq_job_id_t                  prep_cpe_job,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  est_trk_cpe_valid,
    output blx_cpe_t              est_trk_cpe,
    output logic                  est_stats_valid,
    output logic     [LINK_W-1:0] est_stats_link,
    output logic     [      15:0] est_stats_snr
);

  localparam int SNR_W = 16;
  localparam int SNR_MANT_W = 16;
  localparam int SNR_PROD_W = SNR_MANT_W + EQ_RECIP_W;
  localparam int SNR_WIDE_W = SNR_PROD_W + 9;
  localparam int SNR_ALIGN = EQ_RECIP_FRAC - 1 - EQ_SNR_FRAC;
  localparam int CPE_W = BIN_W;
  localparam int POW_DROP_W = $clog2(EQ_PPOW_W);

  // Pilot walk
  logic [NUM_PILOTS-1:0] walk;
  logic [           1:0] walk_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk <= '0;
    else walk <= {walk[NUM_PILOTS-2:0], prep_cpe_valid};
  end

  always_comb begin
    walk_index = 2'd0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      if (walk[p]) walk_index = 2'(p);
    end
  end

  // Picked pilot, in one copy for each group of products that reads it, which keeps the load on each
  // register low
  localparam int PARTS = 3;
  localparam int HALVES = 2;
  localparam int LOW_HALF = 0;
  localparam int HIGH_HALF = 1;

  logic valid_k1;
  logic start_k1;
  (* keep *) blx_eq_ls_t [PARTS-1:0] ls_straight_k1;
  (* keep *) blx_eq_ls_t [PARTS-1:0] ls_cross_k1;
  (* keep *) blx_eq_ls_t [PARTS-1:0] ls_power_k1;
  (* keep *) blx_eq_ls_t ls_power_split_k1;
  (* keep *) blx_eq_ref_t [HALVES-1:0] ref_straight_k1;
  (* keep *) blx_eq_ref_t [HALVES-1:0] ref_cross_k1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_k1 <= 1'b0;
      start_k1 <= 1'b0;
    end else begin
      valid_k1 <= |walk;
      start_k1 <= walk[0];
    end
  end

  always_ff @(posedge clk) begin
    if (|walk) begin
      for (int part = 0; part < PARTS; part++) begin
        ls_straight_k1[part] <= prep_cpe_ls[walk_index];
        ls_cross_k1[part]    <= prep_cpe_ls[walk_index];
        ls_power_k1[part]    <= prep_cpe_ls[walk_index];
      end
      ls_power_split_k1 <= prep_cpe_ls[walk_index];
      ref_straight_k1   <= {HALVES{prep_cpe_ref[walk_index]}};
      ref_cross_k1      <= {HALVES{prep_cpe_ref[walk_index]}};
    end
  end

  // Products, each in three parts of its second operand: two unsigned parts of PART_BITS bits and the
  // signed rest
  localparam int PART_BITS = 7;
  localparam int PROD_W = EQ_LS_W + PART_BITS;
  localparam int PART_SUM_W = PROD_W + 1;
  localparam int PART_ACC_W = PART_SUM_W + 3;
  localparam int TOP_SHIFT = PART_BITS * (PARTS - 1);
  localparam int REF_TOP_W = EQ_REF_W - TOP_SHIFT;
  localparam int LS_TOP_W = EQ_LS_W - TOP_SHIFT;

  // Every product is also split by the low and high bits of its LS value and joined by the part
  // sums. A full-width part has the longest carry chain of the stage. Each part is formed at the
  // width it can reach, and the signed rest keeps its own width too, so its sign bit drives one row
  // of the multiplier and not several.
  localparam int LOW_W = 10;
  localparam int HIGH_W = EQ_LS_W - LOW_W;
  localparam int LOW_PROD_W = LOW_W + PART_BITS + 1;
  localparam int HIGH_PROD_W = HIGH_W + PART_BITS;

  // Correlation products
  function automatic logic signed [LOW_PROD_W-1:0] corr_low_part(
      input logic [LOW_W-1:0] low, input logic [EQ_REF_W-1:0] operand, input int part);
    return $signed({1'b0, low}) * $signed({1'b0, operand[PART_BITS*part+:PART_BITS]});
  endfunction

  function automatic logic signed [HIGH_PROD_W-1:0] corr_high_part(
      input logic signed [HIGH_W-1:0] high, input logic [EQ_REF_W-1:0] operand, input int part);
    return high * $signed({1'b0, operand[PART_BITS*part+:PART_BITS]});
  endfunction

  function automatic logic signed [LOW_PROD_W-1:0] corr_low_top(
      input logic [LOW_W-1:0] low, input logic signed [EQ_REF_W-1:0] operand);
    return $signed({1'b0, low}) * REF_TOP_W'(operand >>> TOP_SHIFT);
  endfunction

  function automatic logic signed [HIGH_PROD_W-1:0] corr_high_top(
      input logic signed [HIGH_W-1:0] high, input logic signed [EQ_REF_W-1:0] operand);
    return high * REF_TOP_W'(operand >>> TOP_SHIFT);
  endfunction

  // Power products
  function automatic logic signed [LOW_PROD_W-1:0] times_low_part(
      input logic [LOW_W-1:0] low, input logic [EQ_LS_W-1:0] operand, input int part);
    return $signed({1'b0, low}) * $signed({1'b0, operand[PART_BITS*part+:PART_BITS]});
  endfunction

  function automatic logic signed [HIGH_PROD_W-1:0] times_high_part(
      input logic signed [HIGH_W-1:0] high, input logic [EQ_LS_W-1:0] operand, input int part);
    return high * $signed({1'b0, operand[PART_BITS*part+:PART_BITS]});
  endfunction

  function automatic logic signed [LOW_PROD_W-1:0] times_low_top(
      input logic [LOW_W-1:0] low, input logic signed [EQ_LS_W-1:0] operand);
    return $signed({1'b0, low}) * LS_TOP_W'(operand >>> TOP_SHIFT);
  endfunction

  function automatic logic signed [HIGH_PROD_W-1:0] times_high_top(
      input logic signed [HIGH_W-1:0] high, input logic signed [EQ_LS_W-1:0] operand);
    return high * LS_TOP_W'(operand >>> TOP_SHIFT);
  endfunction

  logic                          valid_m1;
  logic                          start_m1;
  logic signed [ LOW_PROD_W-1:0] corr_rr_low_m1 [PARTS];
  logic signed [HIGH_PROD_W-1:0] corr_rr_high_m1[PARTS];
  logic signed [ LOW_PROD_W-1:0] corr_ii_low_m1 [PARTS];
  logic signed [HIGH_PROD_W-1:0] corr_ii_high_m1[PARTS];
  logic signed [ LOW_PROD_W-1:0] corr_ir_low_m1 [PARTS];
  logic signed [HIGH_PROD_W-1:0] corr_ir_high_m1[PARTS];
  logic signed [ LOW_PROD_W-1:0] corr_ri_low_m1 [PARTS];
  logic signed [HIGH_PROD_W-1:0] corr_ri_high_m1[PARTS];
  logic signed [ LOW_PROD_W-1:0] pow_re_low_m1  [PARTS];
  logic signed [HIGH_PROD_W-1:0] pow_re_high_m1 [PARTS];
  logic signed [ LOW_PROD_W-1:0] pow_im_low_m1  [PARTS];
  logic signed [HIGH_PROD_W-1:0] pow_im_high_m1 [PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      start_m1 <= 1'b0;
    end else begin
      valid_m1 <= valid_k1;
      start_m1 <= start_k1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_k1) begin
      for (int part = 0; part < PARTS - 1; part++) begin
        corr_rr_low_m1[part] <= corr_low_part(
            ls_straight_k1[part].re[LOW_W-1:0], ref_straight_k1[LOW_HALF].re, part
        );
        corr_rr_high_m1[part] <= corr_high_part(
            ls_straight_k1[part].re[EQ_LS_W-1:LOW_W], ref_straight_k1[HIGH_HALF].re, part
        );
        corr_ii_low_m1[part] <= corr_low_part(
            ls_straight_k1[part].im[LOW_W-1:0], ref_straight_k1[LOW_HALF].im, part
        );
        corr_ii_high_m1[part] <= corr_high_part(
            ls_straight_k1[part].im[EQ_LS_W-1:LOW_W], ref_straight_k1[HIGH_HALF].im, part
        );
        corr_ir_low_m1[part] <= corr_low_part(
            ls_cross_k1[part].im[LOW_W-1:0], ref_cross_k1[LOW_HALF].re, part
        );
        corr_ir_high_m1[part] <= corr_high_part(
            ls_cross_k1[part].im[EQ_LS_W-1:LOW_W], ref_cross_k1[HIGH_HALF].re, part
        );
        corr_ri_low_m1[part] <= corr_low_part(
            ls_cross_k1[part].re[LOW_W-1:0], ref_cross_k1[LOW_HALF].im, part
        );
        corr_ri_high_m1[part] <= corr_high_part(
            ls_cross_k1[part].re[EQ_LS_W-1:LOW_W], ref_cross_k1[HIGH_HALF].im, part
        );
        pow_re_low_m1[part] <= times_low_part(
            ls_power_k1[part].re[LOW_W-1:0], ls_power_split_k1.re, part
        );
        pow_re_high_m1[part] <= times_high_part(
            ls_power_k1[part].re[EQ_LS_W-1:LOW_W], ls_power_split_k1.re, part
        );
        pow_im_low_m1[part] <= times_low_part(
            ls_power_k1[part].im[LOW_W-1:0], ls_power_split_k1.im, part
        );
        pow_im_high_m1[part] <= times_high_part(
            ls_power_k1[part].im[EQ_LS_W-1:LOW_W], ls_power_split_k1.im, part
        );
      end
      corr_rr_low_m1[PARTS-1] <= corr_low_top(
          ls_straight_k1[PARTS-1].re[LOW_W-1:0], ref_straight_k1[LOW_HALF].re
      );
      corr_rr_high_m1[PARTS-1] <= corr_high_top(
          ls_straight_k1[PARTS-1].re[EQ_LS_W-1:LOW_W], ref_straight_k1[HIGH_HALF].re
      );
      corr_ii_low_m1[PARTS-1] <= corr_low_top(
          ls_straight_k1[PARTS-1].im[LOW_W-1:0], ref_straight_k1[LOW_HALF].im
      );
      corr_ii_high_m1[PARTS-1] <= corr_high_top(
          ls_straight_k1[PARTS-1].im[EQ_LS_W-1:LOW_W], ref_straight_k1[HIGH_HALF].im
      );
      corr_ir_low_m1[PARTS-1] <= corr_low_top(
          ls_cross_k1[PARTS-1].im[LOW_W-1:0], ref_cross_k1[LOW_HALF].re
      );
      corr_ir_high_m1[PARTS-1] <= corr_high_top(
          ls_cross_k1[PARTS-1].im[EQ_LS_W-1:LOW_W], ref_cross_k1[HIGH_HALF].re
      );
      corr_ri_low_m1[PARTS-1] <= corr_low_top(
          ls_cross_k1[PARTS-1].re[LOW_W-1:0], ref_cross_k1[LOW_HALF].im
      );
      corr_ri_high_m1[PARTS-1] <= corr_high_top(
          ls_cross_k1[PARTS-1].re[EQ_LS_W-1:LOW_W], ref_cross_k1[HIGH_HALF].im
      );
      pow_re_low_m1[PARTS-1] <= times_low_top(
          ls_power_k1[PARTS-1].re[LOW_W-1:0], ls_power_split_k1.re
      );
      pow_re_high_m1[PARTS-1] <= times_high_top(
          ls_power_k1[PARTS-1].re[EQ_LS_W-1:LOW_W], ls_power_split_k1.re
      );
      pow_im_low_m1[PARTS-1] <= times_low_top(
          ls_power_k1[PARTS-1].im[LOW_W-1:0], ls_power_split_k1.im
      );
      pow_im_high_m1[PARTS-1] <= times_high_top(
          ls_power_k1[PARTS-1].im[EQ_LS_W-1:LOW_W], ls_power_split_k1.im
      );
    end
  end

  // Sums of the products part by part, so the next stages add short words
  logic                         valid_j1;
  logic                         start_j1;
  logic signed [PART_SUM_W-1:0] corr_re_j1[PARTS];
  logic signed [PART_SUM_W-1:0] corr_im_j1[PARTS];
  logic signed [PART_SUM_W-1:0] pow_j1    [PARTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_j1 <= 1'b0;
      start_j1 <= 1'b0;
    end else begin
      valid_j1 <= valid_m1;
      start_j1 <= start_m1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m1) begin
      for (int part = 0; part < PARTS; part++) begin
        corr_re_j1[part] <= ((PART_SUM_W'(corr_rr_high_m1[part]) +
            PART_SUM_W'(corr_ii_high_m1[part])) <<< LOW_W) +
            PART_SUM_W'(corr_rr_low_m1[part]) + PART_SUM_W'(corr_ii_low_m1[part]);
        corr_im_j1[part] <= ((PART_SUM_W'(corr_ir_high_m1[part]) -
            PART_SUM_W'(corr_ri_high_m1[part])) <<< LOW_W) +
            PART_SUM_W'(corr_ir_low_m1[part]) - PART_SUM_W'(corr_ri_low_m1[part]);
        pow_j1[part] <= ((PART_SUM_W'(pow_re_high_m1[part]) + PART_SUM_W'(pow_im_high_m1[part]))
            <<< LOW_W) + PART_SUM_W'(pow_re_low_m1[part]) + PART_SUM_W'(pow_im_low_m1[part]);
      end
    end
  end

  // Accumulate the parts over the pilots
  localparam int CORR_LOW_W = 3 * PART_BITS;
  localparam int CORR_CARRY_W = 2;
  localparam int CORR_HIGH_W = EQ_CORR_W - CORR_LOW_W;
  // Twelve low parts of the pilot power, three for each pilot, need four bits more than one
  localparam int POW_LOW_W = CORR_LOW_W + 4;
  localparam int POW_HIGH_W = EQ_PPOW_W - CORR_LOW_W;

  // Antenna B starts from antenna A's sums, so the correlation comes out with both antennas added and
  // needs no wide add after the accumulators. Each accumulator is loaded with its start value a cycle
  // before its first pilot arrives, which keeps the restart select off the add.
  logic                         valid_m2;
  logic                         start_m2;
  logic                         last_m2;
  logic        [NUM_PILOTS-1:0] count_m2;
  logic                         preload;
  logic signed [PART_ACC_W-1:0] corr_re_m2  [PARTS];
  logic signed [PART_ACC_W-1:0] corr_im_m2  [PARTS];
  logic        [ POW_LOW_W-1:0] pow_low_m2;
  logic        [POW_HIGH_W-1:0] pow_high_m2;
  logic signed [PART_ACC_W-1:0] held_re     [PARTS];
  logic signed [PART_ACC_W-1:0] held_im     [PARTS];
  logic                         antenna_sum;
  logic                         hold_only;

  assign antenna_sum = (NUM_ANTENNAS == 2) && prep_cpe_antenna;
  assign hold_only   = (NUM_ANTENNAS == 2) && !prep_cpe_antenna;
  assign preload     = valid_m1 && start_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2 <= 1'b0;
      start_m2 <= 1'b0;
    end else begin
      valid_m2 <= valid_j1;
      start_m2 <= start_j1;
    end
  end

  // The pilot power is summed in two halves of its bits: the low CORR_LOW_W bits of the three parts
  // at their places with their carries, and the rest above them. Joining the halves then takes one
  // short add.
  logic [ POW_LOW_W-1:0] pow_low_next;
  logic [POW_HIGH_W-1:0] pow_high_next;

  assign pow_low_next = pow_low_m2 + POW_LOW_W'(pow_j1[0][CORR_LOW_W-1:0]) +
      POW_LOW_W'({pow_j1[1][CORR_LOW_W-PART_BITS-1:0], PART_BITS'(0)}) +
      POW_LOW_W'({pow_j1[2][CORR_LOW_W-2*PART_BITS-1:0], (2 * PART_BITS)'(0)});
  assign pow_high_next = pow_high_m2 + POW_HIGH_W'(pow_j1[0] >>> CORR_LOW_W) +
      POW_HIGH_W'(pow_j1[1] >>> (CORR_LOW_W - PART_BITS)) +
      POW_HIGH_W'(pow_j1[2] >>> (CORR_LOW_W - 2 * PART_BITS));

  // Jobs are at least 32 cycles apart, so the last sums are read long before the next preload.
  always_ff @(posedge clk) begin
    if (preload) begin
      for (int part = 0; part < PARTS; part++) begin
        corr_re_m2[part] <= antenna_sum ? held_re[part] : '0;
        corr_im_m2[part] <= antenna_sum ? held_im[part] : '0;
      end
      pow_low_m2  <= '0;
      pow_high_m2 <= '0;
    end else if (valid_j1) begin
      for (int part = 0; part < PARTS; part++) begin
        corr_re_m2[part] <= corr_re_m2[part] + PART_ACC_W'(corr_re_j1[part]);
        corr_im_m2[part] <= corr_im_m2[part] + PART_ACC_W'(corr_im_j1[part]);
      end
      pow_low_m2  <= pow_low_next;
      pow_high_m2 <= pow_high_next;
    end
  end

  // Join the parts once the last pilot is in. The correlation is joined in two halves over two
  // stages: the low CORR_LOW_W bits of the three parts with their carry here, and the rest of each
  // part added to that carry on the way to the total, so neither stage has a long carry chain.
  logic                                      done_acc;
  logic        [CORR_LOW_W+CORR_CARRY_W-1:0] corr_re_low_acc;
  logic        [CORR_LOW_W+CORR_CARRY_W-1:0] corr_im_low_acc;
  logic signed [            CORR_HIGH_W-1:0] corr_re_high_acc;
  logic signed [            CORR_HIGH_W-1:0] corr_im_high_acc;
  logic        [              EQ_PPOW_W-1:0] pow_acc;

  // Low bits of the three parts at their places, summed with their carry
  function automatic logic [CORR_LOW_W+CORR_CARRY_W-1:0] joined_low(
      input logic [CORR_LOW_W-2*PART_BITS-1:0] high, input logic [CORR_LOW_W-PART_BITS-1:0] middle,
      input logic [CORR_LOW_W-1:0] low);
    localparam int W = CORR_LOW_W + CORR_CARRY_W;
    return W'({high, (2 * PART_BITS)'(0)}) + W'({middle, PART_BITS'(0)}) + W'(low);
  endfunction

  // Rest of the three parts above the low bits
  function automatic logic signed [CORR_HIGH_W-1:0] joined_high(
      input logic signed [PART_ACC_W-1:0] high, input logic signed [PART_ACC_W-1:0] middle,
      input logic signed [PART_ACC_W-1:0] low);
    return CORR_HIGH_W'(high >>> (CORR_LOW_W - 2 * PART_BITS)) +
        CORR_HIGH_W'(middle >>> (CORR_LOW_W - PART_BITS)) + CORR_HIGH_W'(low >>> CORR_LOW_W);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_m2 <= '0;
      done_acc <= 1'b0;
    end else begin
      if (valid_m2) count_m2 <= start_m2 ? NUM_PILOTS'(1) : count_m2 + 1'b1;
      done_acc <= last_m2;
    end
  end

  always_ff @(posedge clk) begin
    if (done_acc && hold_only) begin
      for (int part = 0; part < PARTS; part++) begin
        held_re[part] <= corr_re_m2[part];
        held_im[part] <= corr_im_m2[part];
      end
    end
  end

  assign last_m2 = valid_m2 && !start_m2 && (count_m2 == NUM_PILOTS'(NUM_PILOTS - 1));

  always_ff @(posedge clk) begin
    if (last_m2) begin
      corr_re_low_acc <= joined_low(
          corr_re_m2[2][CORR_LOW_W-2*PART_BITS-1:0],
          corr_re_m2[1][CORR_LOW_W-PART_BITS-1:0],
          corr_re_m2[0][CORR_LOW_W-1:0]
      );
      corr_im_low_acc <= joined_low(
          corr_im_m2[2][CORR_LOW_W-2*PART_BITS-1:0],
          corr_im_m2[1][CORR_LOW_W-PART_BITS-1:0],
          corr_im_m2[0][CORR_LOW_W-1:0]
      );
      corr_re_high_acc <= joined_high(corr_re_m2[2], corr_re_m2[1], corr_re_m2[0]);
      corr_im_high_acc <= joined_high(corr_im_m2[2], corr_im_m2[1], corr_im_m2[0]);
      pow_acc <= {
        pow_high_m2 + POW_HIGH_W'(pow_low_m2[POW_LOW_W-1:CORR_LOW_W]), pow_low_m2[CORR_LOW_W-1:0]
      };
    end
  end

  // Total over antennas, held back for antenna A
  logic                        valid_n1;
  logic signed [EQ_CORR_W-1:0] total_re_n1;
  logic signed [EQ_CORR_W-1:0] total_im_n1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_n1 <= 1'b0;
    else valid_n1 <= done_acc && !hold_only;
  end

  always_ff @(posedge clk) begin
    if (done_acc && !hold_only) begin
      total_re_n1 <= {
        corr_re_high_acc + CORR_HIGH_W'(corr_re_low_acc[CORR_LOW_W+:CORR_CARRY_W]),
        corr_re_low_acc[CORR_LOW_W-1:0]
      };
      total_im_n1 <= {
        corr_im_high_acc + CORR_HIGH_W'(corr_im_low_acc[CORR_LOW_W+:CORR_CARRY_W]),
        corr_im_low_acc[CORR_LOW_W-1:0]
      };
    end
  end

  // Normalize the correlation to 16 bits, truncating
  logic                          valid_n2;
  logic signed [  EQ_CORR_W-1:0] total_re_n2;
  logic signed [  EQ_CORR_W-1:0] total_im_n2;
  logic        [EQ_LENGTH_W-1:0] drop_n2;
  logic        [EQ_LENGTH_W-1:0] corr_length;

  assign corr_length = eq_bitlen(
      eq_fit_magnitude(64'(total_re_n1)) | eq_fit_magnitude(64'(total_im_n1))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_n2 <= 1'b0;
    else valid_n2 <= valid_n1;
  end

  always_ff @(posedge clk) begin
    if (valid_n1) begin
      total_re_n2 <= total_re_n1;
      total_im_n2 <= total_im_n1;
      drop_n2     <= (corr_length > EQ_LENGTH_W'(CPE_W - 1)) ?
          corr_length - EQ_LENGTH_W'(CPE_W - 1) : '0;
    end
  end

  logic first_of_hop;
  logic no_update;

  assign first_of_hop = prep_cpe_job.first_of_hop;
  assign no_update    = first_of_hop || prep_cpe_job.burst || prep_cpe_job.blind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_trk_cpe_valid <= 1'b0;
    else est_trk_cpe_valid <= valid_n2;
  end

  always_ff @(posedge clk) begin
    if (valid_n2) begin
      est_trk_cpe.link         <= prep_cpe_job.link;
      est_trk_cpe.epoch        <= prep_cpe_job.epoch;
      est_trk_cpe.hop          <= prep_cpe_job.hop;
      est_trk_cpe.symbol       <= prep_cpe_job.symbol;
      est_trk_cpe.first_of_hop <= first_of_hop;
      est_trk_cpe.burst        <= prep_cpe_job.burst || prep_cpe_job.blind;
      // A hop's first symbol and a blind job have no reference, and a burst symbol's pilots are not
      // to be trusted
      est_trk_cpe.corr_re      <= no_update ? '0 : CPE_W'(total_re_n2 >>> drop_n2);
      est_trk_cpe.corr_im      <= no_update ? '0 : CPE_W'(total_im_n2 >>> drop_n2);
    end
  end

  // Pilot SNR: 2 * sum |LS|^2 / N in Q10.6, per antenna symbol
  logic                   valid_s1;
  logic [ SNR_MANT_W-1:0] pow_mant_s1;
  logic [ POW_DROP_W-1:0] pow_drop_s1;
  logic [ POW_DROP_W-1:0] pow_drop;
  logic [EQ_LENGTH_W-1:0] pow_length;

  assign pow_length = eq_bitlen(64'(pow_acc));
  assign pow_drop = (pow_length > EQ_LENGTH_W'(SNR_MANT_W)) ?
      POW_DROP_W'(pow_length - EQ_LENGTH_W'(SNR_MANT_W)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= done_acc;
  end

  always_ff @(posedge clk) begin
    if (done_acc) begin
      pow_mant_s1 <= SNR_MANT_W'(pow_acc >> pow_drop);
      pow_drop_s1 <= pow_drop;
    end
  end

  // The product carries the reciprocal's 15 fraction bits. Taking 2/N to Q10.6 drops 15 - 1 - 6 of them.
  // It is formed in four parts, on the halves of the mantissa and of the reciprocal.
  localparam int RECIP_LOW_W = EQ_RECIP_W / 2;
  localparam int MANT_LOW_W = SNR_MANT_W / 2;
  localparam int SNR_PART_W = MANT_LOW_W + RECIP_LOW_W;

  logic                          valid_s2;
  logic        [ SNR_PART_W-1:0] snr_high_high_s2;
  logic        [ SNR_PART_W-1:0] snr_high_low_s2;
  logic        [ SNR_PART_W-1:0] snr_low_high_s2;
  logic        [ SNR_PART_W-1:0] snr_low_low_s2;
  logic signed [ EQ_SHIFT_W-1:0] snr_move_s2;
  logic        [ MANT_LOW_W-1:0] mant_high;
  logic        [ MANT_LOW_W-1:0] mant_low;
  logic        [RECIP_LOW_W-1:0] recip_high;
  logic        [RECIP_LOW_W-1:0] recip_low;

  assign mant_high  = pow_mant_s1[SNR_MANT_W-1:MANT_LOW_W];
  assign mant_low   = pow_mant_s1[MANT_LOW_W-1:0];
  assign recip_high = prep_cpe_recip[EQ_RECIP_W-1:RECIP_LOW_W];
  assign recip_low  = prep_cpe_recip[RECIP_LOW_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      snr_high_high_s2 <= mant_high * recip_high;
      snr_high_low_s2 <= mant_high * recip_low;
      snr_low_high_s2 <= mant_low * recip_high;
      snr_low_low_s2 <= mant_low * recip_low;
      snr_move_s2 <= EQ_SHIFT_W'(pow_drop_s1) - EQ_SHIFT_W'(prep_cpe_lead) - EQ_SHIFT_W'(SNR_ALIGN);
    end
  end

  logic                         valid_s3;
  logic        [SNR_PROD_W-1:0] snr_prod_s3;
  logic signed [EQ_SHIFT_W-1:0] snr_move_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      snr_prod_s3 <= (SNR_PROD_W'(snr_high_high_s2) << (MANT_LOW_W + RECIP_LOW_W)) +
          (SNR_PROD_W'(snr_high_low_s2) << MANT_LOW_W) + (SNR_PROD_W'(snr_low_high_s2) << RECIP_LOW_W) +
          SNR_PROD_W'(snr_low_low_s2);
      snr_move_s3 <= snr_move_s2;
    end
  end

  function automatic logic [SNR_W-1:0] scale_snr(input logic [SNR_PROD_W-1:0] value,
                                                 input logic signed [EQ_SHIFT_W-1:0] move);
    logic [SNR_WIDE_W-1:0] moved;
    if (move >= 0) moved = SNR_WIDE_W'(value) << move;
    else moved = SNR_WIDE_W'(value) >> (-move);
    if (moved > SNR_WIDE_W'({SNR_W{1'b1}})) return {SNR_W{1'b1}};
    return SNR_W'(moved);
  endfunction

  logic             valid_s4;
  logic [SNR_W-1:0] snr_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) snr_s4 <= scale_snr(snr_prod_s3, snr_move_s3);
  end

  logic [SNR_W-1:0] held_snr;
  logic [  SNR_W:0] snr_total;

  assign snr_total = antenna_sum ? (SNR_W + 1)'(snr_s4) + (SNR_W + 1)'(held_snr) :
                                   (SNR_W + 1)'(snr_s4);

  // A lost job reports no SNR, as a dropped symbol reports none. Its CPE still goes to tracking, which
  // knows the job is lost and leaves the CPE out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) est_stats_valid <= 1'b0;
    else est_stats_valid <= valid_s4 && !hold_only && !prep_cpe_job.lost;
  end

  always_ff @(posedge clk) begin
    if (valid_s4 && hold_only) held_snr <= snr_s4;
    if (valid_s4 && !hold_only) begin
      est_stats_link <= prep_cpe_job.link;
      est_stats_snr  <= snr_total[SNR_W] ? {SNR_W{1'b1}} : snr_total[SNR_W-1:0];
    end
  end

endmodule
