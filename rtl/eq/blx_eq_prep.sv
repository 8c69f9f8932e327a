// Per-symbol estimation: the noise estimate and its reciprocal, and the pilot references of each stream.
// The stream's state is read when a symbol arrives, the stored pilots and the previous symbol's LS values
// are turned for a window move, the pilots are smoothed with the new LS values, and the result is written
// back and normalized for interpolation. The turned LS values are the reference of the CPE.
module blx_eq_prep
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_clear_valid,
    input logic [LINK_W-1:0] init_clear_index,

    input logic            cap_prep_valid,
    input blx_eq_capture_t cap_prep_symbol,

    output blx_eq_sym_t prep_bin_symbol,

    output logic                            prep_cpe_valid,
    output blx_eq_ls_t     [NUM_PILOTS-1:0] prep_cpe_ls,
    output blx_eq_ref_t    [NUM_PILOTS-1:0] prep_cpe_ref,
    output logic           [EQ_RECIP_W-1:0] prep_cpe_recip,
    output logic           [ EQ_LEAD_W-1:0] prep_cpe_lead,
    output logic                            prep_cpe_antenna,
    output blx_eq_job_id_t                  prep_cpe_job
);

  localparam int ROT_PRODUCT_W = EQ_REF_W + EQ_COEF_W;
  localparam int ROT_SUM_W = ROT_PRODUCT_W + 1;
  localparam int DIFF_W = EQ_REF_W + 1;
  localparam int NULL_SUM_SHIFT = $clog2(NUM_NULLS);
  localparam int FRAC_ALIGN = NULL_SUM_SHIFT + EQ_FRAC;

  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) return {link[LINK_W-2:0], antenna};
    return link;
  endfunction

  function automatic logic signed [EQ_REF_W-1:0] saturate_ref(
      input logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] value);
    localparam logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] Max = (1 <<< (EQ_REF_W - 1)) - 1;
    localparam logic signed [ROT_SUM_W-EQ_COEF_FRAC-1:0] Min = -(1 <<< (EQ_REF_W - 1));
    if (value > Max) return EQ_REF_W'(Max);
    if (value < Min) return EQ_REF_W'(Min);
    return EQ_REF_W'(value);
  endfunction

  logic [6:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[5:0], cap_prep_valid};
    end
  end

  // Stream state
  localparam int STATE_W = $bits(blx_eq_state_t);

  logic                         state_write;
  logic          [STREAM_W-1:0] state_write_index;
  blx_eq_state_t                state_write_data;
  logic                         state_ram_write;
  logic          [STREAM_W-1:0] state_ram_write_index;
  blx_eq_state_t                state_ram_write_data;
  blx_eq_state_t                state_p1;

  // The context clear owns the write port while it runs, and no symbol arrives then
  assign state_ram_write       = init_clear_valid || state_write;
  assign state_ram_write_index = init_clear_valid ? init_clear_index : state_write_index;
  assign state_ram_write_data  = init_clear_valid ? '0 : state_write_data;

  blx_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_ram_write),
      .wr_addr(state_ram_write_index),
      .wr_data(state_ram_write_data),
      .rd_en  (cap_prep_valid),
      .rd_addr(stream_of(cap_prep_symbol.job.job.link, cap_prep_symbol.antenna)),
      .rd_data(state_p1)
  );

  // Symbol, and the stream it belongs to
  blx_eq_capture_t                symbol_p1;
  logic            [STREAM_W-1:0] stream_p1;

  always_ff @(posedge clk) begin
    if (cap_prep_valid) begin
      symbol_p1 <= cap_prep_symbol;
      stream_p1 <= stream_of(cap_prep_symbol.job.job.link, cap_prep_symbol.antenna);
    end
  end

  logic first_p1;
  logic step_p1;
  logic step_down_p1;

  assign first_p1     = symbol_p1.job.job.first_of_hop;
  assign step_p1      = !first_p1 && (symbol_p1.job.shift_step != 2'sd0);
  assign step_down_p1 = symbol_p1.job.shift_step[1];

  // Noise step 1: count and difference
  logic        [EQ_COUNT_W-1:0] count_p2;
  logic        [           1:0] weight_shift_p2;
  logic signed [  EQ_NOISE_W:0] noise_diff_p2;
  logic        [EQ_NOISE_W-1:0] noise_old_p2;
  logic        [EQ_COUNT_W-1:0] count_next;

  always_comb begin
    if (first_p1) count_next = EQ_COUNT_W'(1);
    else if (&state_p1.count) count_next = state_p1.count;
    else count_next = state_p1.count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      count_p2 <= count_next;
      weight_shift_p2 <= (count_next >= 8) ? 2'd3 : (count_next >= 4) ? 2'd2 :
                         (count_next >= 2) ? 2'd1 : 2'd0;
      noise_diff_p2 <= $signed({1'b0, symbol_p1.noise_sum}) - $signed({1'b0, state_p1.noise});
      noise_old_p2 <= state_p1.noise;
    end
  end

  // Pilot turn step 1: products with the pilot's constant
  // The multipliers take the stored pilots in the first cycle and the previous LS values in the next,
  // so both turns share them.
  logic signed [ROT_PRODUCT_W-1:0] rot_re_cos_p2[NUM_PILOTS];
  logic signed [ROT_PRODUCT_W-1:0] rot_im_sin_p2[NUM_PILOTS];
  logic signed [ROT_PRODUCT_W-1:0] rot_re_sin_p2[NUM_PILOTS];
  logic signed [ROT_PRODUCT_W-1:0] rot_im_cos_p2[NUM_PILOTS];
  blx_eq_ref_t [   NUM_PILOTS-1:0] ref_p2;
  blx_eq_ref_t [   NUM_PILOTS-1:0] previous_p2;
  blx_eq_ref_t [   NUM_PILOTS-1:0] turn_operand;
  logic                            step_p2;
  logic                            step_down_p2;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      turn_operand[p] = valid_pipe[0] ? state_p1.pilot[p] : previous_p2[p];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[0] || valid_pipe[1]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        rot_re_cos_p2[p] <= turn_operand[p].re * EQ_ROT_COS[p];
        rot_im_sin_p2[p] <= turn_operand[p].im * EQ_ROT_SIN[p];
        rot_re_sin_p2[p] <= turn_operand[p].re * EQ_ROT_SIN[p];
        rot_im_cos_p2[p] <= turn_operand[p].im * EQ_ROT_COS[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        previous_p2[p].re <= EQ_REF_W'(state_p1.previous[p].re);
        previous_p2[p].im <= EQ_REF_W'(state_p1.previous[p].im);
      end
      ref_p2       <= state_p1.pilot;
      step_p2      <= step_p1;
      step_down_p2 <= step_down_p1;
    end
  end

  // Noise step 2: running mean, restarted on the first symbol of a hop
  logic [EQ_NOISE_W-1:0] noise_p3;

  // The mean lies between the old value and the new sum, so the add cannot wrap.
  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      noise_p3 <= first_p1 ? symbol_p1.noise_sum :
                             noise_old_p2 + EQ_NOISE_W'(noise_diff_p2 >>> weight_shift_p2);
    end
  end

  // Pilot turn step 2: sums, rounded half up
  // A later window turns bin k by exp(+j 2 pi k / 32), an earlier one by its conjugate.
  logic signed [ ROT_SUM_W-1:0] rot_sum_re_p3[NUM_PILOTS];
  logic signed [ ROT_SUM_W-1:0] rot_sum_im_p3[NUM_PILOTS];
  blx_eq_ref_t [NUM_PILOTS-1:0] ref_p3;
  logic                         step_p3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1] || valid_pipe[2]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        if (step_down_p2) begin
          rot_sum_re_p3[p] <= ROT_SUM_W'(rot_re_cos_p2[p]) + ROT_SUM_W'(rot_im_sin_p2[p]) +
                              ROT_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));
          rot_sum_im_p3[p] <= ROT_SUM_W'(rot_im_cos_p2[p]) - ROT_SUM_W'(rot_re_sin_p2[p]) +
                              ROT_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));
        end else begin
          rot_sum_re_p3[p] <= ROT_SUM_W'(rot_re_cos_p2[p]) - ROT_SUM_W'(rot_im_sin_p2[p]) +
                              ROT_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));
          rot_sum_im_p3[p] <= ROT_SUM_W'(rot_im_cos_p2[p]) + ROT_SUM_W'(rot_re_sin_p2[p]) +
                              ROT_SUM_W'(1 <<< (EQ_COEF_FRAC - 1));
        end
      end
    end
    if (valid_pipe[1]) begin
      ref_p3  <= ref_p2;
      step_p3 <= step_p2;
    end
  end

  // Noise floor, then the reciprocal
  logic [EQ_NOISE_W-1:0] noise_floored_p4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      noise_floored_p4 <= (noise_p3 < EQ_NOISE_W'(EQ_NOISE_FLOOR)) ? EQ_NOISE_W'(EQ_NOISE_FLOOR) :
                                                                     noise_p3;
    end
  end

  logic                  recip_valid;
  logic [EQ_RECIP_W-1:0] recip_value;
  logic [ EQ_LEAD_W-1:0] recip_lead;

  blx_nr_recip #(
      .IN_W(EQ_NOISE_W)
  ) u_noise_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_pipe[3]),
      .in_value (noise_floored_p4),
      .out_valid(recip_valid),
      .out_recip(recip_value),
      .out_lead (recip_lead)
  );

  // Aligned reference and previous LS values: turned, or as stored
  blx_eq_ref_t [NUM_PILOTS-1:0] ref_aligned;
  blx_eq_ref_t [NUM_PILOTS-1:0] previous_aligned;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        if (step_p3) begin
          ref_aligned[p].re <= saturate_ref(rot_sum_re_p3[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
          ref_aligned[p].im <= saturate_ref(rot_sum_im_p3[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
        end else begin
          ref_aligned[p] <= ref_p3[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        if (step_p3) begin
          previous_aligned[p].re <= saturate_ref(rot_sum_re_p3[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
          previous_aligned[p].im <= saturate_ref(rot_sum_im_p3[p][ROT_SUM_W-1:EQ_COEF_FRAC]);
        end else begin
          previous_aligned[p] <= previous_p2[p];
        end
      end
    end
  end

  // Smoothing step 1: difference to the new LS values
  logic signed [DIFF_W-1:0] smooth_diff_re_p5[NUM_PILOTS];
  logic signed [DIFF_W-1:0] smooth_diff_im_p5[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        smooth_diff_re_p5[p] <= DIFF_W'(symbol_p1.ls[p].re) - DIFF_W'(ref_aligned[p].re);
        smooth_diff_im_p5[p] <= DIFF_W'(symbol_p1.ls[p].im) - DIFF_W'(ref_aligned[p].im);
      end
    end
  end

  // Smoothing step 2, which gives the stream's new state
  logic                         smooth_on;
  blx_eq_ref_t [NUM_PILOTS-1:0] pilot_next;
  blx_eq_ref_t [NUM_PILOTS-1:0] pilot_p6;

  assign smooth_on = !first_p1 && symbol_p1.job.job.cfg.smooth_en;

  always_comb begin
    for (int p = 0; p < NUM_PILOTS; p++) begin
      if (smooth_on) begin
        pilot_next[p].re = ref_aligned[p].re +
            EQ_REF_W'(smooth_diff_re_p5[p] >>> symbol_p1.job.job.cfg.smooth_shift);
        pilot_next[p].im = ref_aligned[p].im +
            EQ_REF_W'(smooth_diff_im_p5[p] >>> symbol_p1.job.job.cfg.smooth_shift);
      end else begin
        pilot_next[p].re = EQ_REF_W'(symbol_p1.ls[p].re);
        pilot_next[p].im = EQ_REF_W'(symbol_p1.ls[p].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) pilot_p6 <= pilot_next;
  end

  assign state_write               = valid_pipe[4];
  assign state_write_index         = stream_p1;
  assign state_write_data.noise    = noise_p3;
  assign state_write_data.count    = count_p2;
  assign state_write_data.pilot    = pilot_next;
  assign state_write_data.previous = symbol_p1.ls;

  // Normalizing shift: the pilots are brought below 2^14 in magnitude
  logic        [ EQ_PEXP_W-1:0] pilot_exp_p7;
  blx_eq_ref_t [NUM_PILOTS-1:0] pilot_p7;
  logic        [           6:0] pilot_length;

  always_comb begin
    logic [63:0] magnitude;
    magnitude = '0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      magnitude |= eq_fit_magnitude(64'(pilot_p6[p].re));
      magnitude |= eq_fit_magnitude(64'(pilot_p6[p].im));
    end
    pilot_length = eq_bitlen(magnitude);
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      pilot_exp_p7 <= (pilot_length > 7'(EQ_PM_LIMIT_BITS)) ?
          EQ_PEXP_W'(pilot_length - 7'(EQ_PM_LIMIT_BITS)) : '0;
      pilot_p7 <= pilot_p6;
    end
  end

  // Pilot mantissas, rounded half up
  blx_eq_pm_t [NUM_PILOTS-1:0] pilot_p8;
  logic       [ EQ_PEXP_W-1:0] pilot_exp_p8;

  function automatic logic signed [EQ_PM_W-1:0] round_pilot(input logic signed [EQ_REF_W-1:0] value,
                                                            input logic [EQ_PEXP_W-1:0] shift);
    logic signed [EQ_REF_W:0] biased;
    biased = (EQ_REF_W + 1)'(value);
    if (shift != 0) biased = biased + ((EQ_REF_W + 1)'(1) <<< (shift - 1'b1));
    return EQ_PM_W'(biased >>> shift);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pilot_p8[p].re <= round_pilot(pilot_p7[p].re, pilot_exp_p7);
        pilot_p8[p].im <= round_pilot(pilot_p7[p].im, pilot_exp_p7);
      end
      pilot_exp_p8 <= pilot_exp_p7;
    end
  end

  // Symbol context for the bin path, once the reciprocal is out
  // c = c_int 2^(2 eP + 3 - lead), u = u_int 2^(eP + E + 3 - lead), both taken to 12 fraction bits.
  logic signed [EQ_SHIFT_W-1:0] c_shift;
  logic signed [EQ_SHIFT_W-1:0] u_shift;

  assign c_shift = EQ_SHIFT_W'(2 * pilot_exp_p8) - EQ_SHIFT_W'(recip_lead) +
                   EQ_SHIFT_W'(FRAC_ALIGN);
  assign u_shift = EQ_SHIFT_W'(pilot_exp_p8) + EQ_SHIFT_W'(symbol_p1.bin_exp) -
                   EQ_SHIFT_W'(recip_lead) + EQ_SHIFT_W'(FRAC_ALIGN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_cpe_valid <= 1'b0;
    end else begin
      prep_cpe_valid <= recip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      prep_bin_symbol.pilot <= pilot_p8;
      prep_bin_symbol.recip <= recip_value;
      prep_bin_symbol.c_shift <= c_shift;
      prep_bin_symbol.u_shift <= u_shift;
      prep_bin_symbol.antenna <= symbol_p1.antenna;
      prep_bin_symbol.hdr <= '{
          link: symbol_p1.job.job.link,
          epoch: symbol_p1.job.job.epoch,
          hop: symbol_p1.job.job.hop,
          symbol: symbol_p1.job.job.symbol,
          mod16: symbol_p1.job.job.cfg.mod16,
          acq_miss: symbol_p1.job.job.acq_miss
      };
      prep_cpe_ls <= symbol_p1.ls;
      prep_cpe_ref <= previous_aligned;
      prep_cpe_recip <= recip_value;
      prep_cpe_lead <= recip_lead;
      prep_cpe_antenna <= symbol_p1.antenna;
      prep_cpe_job <= '{
          link: symbol_p1.job.job.link,
          epoch: symbol_p1.job.job.epoch,
          hop: symbol_p1.job.job.hop,
          symbol: symbol_p1.job.job.symbol,
          first_of_hop: first_p1
      };
    end
  end

endmodule
