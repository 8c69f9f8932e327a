// Per-bin path of one antenna: interpolates the channel from the four pilot mantissas, weights it by the
// noise reciprocal, and forms csi = |H|^2/s2 and signal = conj(H) Y / s2 in 12 fraction bits.
// Data bins wait in a fixed delay until their symbol's pilots are ready. A bin whose csi would reach 2^16
// has both terms scaled down together by 2^scale, which keeps their ratio.
module blx_eq_bin_path
  import blx_pkg::*;
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     fft_exp_valid,
    input logic     fft_data_valid,
    input blx_bin_t fft_data_bin,

    input blx_eq_sym_t prep_bin_symbol,

    output logic         bin_term_valid,
    output logic         bin_term_first,
    output logic         bin_term_last,
    output logic         bin_term_antenna,
    output blx_sym_hdr_t bin_term_hdr,
    output blx_eq_term_t bin_term
);

  localparam int INDEX_W = $clog2(NUM_DATA_BINS);
  localparam int DELAY = EQ_DATA_DELAY;
  localparam int PROD_W = EQ_COEF_W + EQ_PM_W;
  localparam int PILOT_SUM_W = PROD_W + 1;
  localparam int PAIR_SUM_W = PROD_W + 2;
  localparam int TOTAL_W = PROD_W + 3;
  localparam int WEIGHT_PROD_W = EQ_H_W + EQ_RECIP_W + 1;
  localparam int SHIFT_WIDE_W = 64;
  localparam int C_PRE_W = EQ_TERM_C_W + 1;
  localparam int U_PRE_W = EQ_TERM_U_W + 1;
  localparam int STAGES = 10;
  localparam int BIN_STAGES = 6;

  // Per-bin side data carried beside the arithmetic
  typedef struct packed {
    logic                         first;
    logic                         last;
    logic                         antenna;
    logic [EQ_RECIP_W-1:0]        recip;
    logic signed [EQ_SHIFT_W-1:0] c_shift;
    logic signed [EQ_SHIFT_W-1:0] u_shift;
    blx_sym_hdr_t                 hdr;
  } side_t;

  // Data index
  logic [INDEX_W-1:0] index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
    end else if (fft_exp_valid) begin
      index <= '0;
    end else if (fft_data_valid) begin
      index <= index + 1'b1;
    end
  end

  // Delay until the symbol's pilots are ready
  logic     [  DELAY-1:0] delay_valid;
  logic     [INDEX_W-1:0] delay_index [DELAY];
  blx_bin_t               delay_bin   [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[DELAY-2:0], fft_data_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (fft_data_valid) begin
      delay_index[0] <= index;
      delay_bin[0]   <= fft_data_bin;
    end
    for (int s = 1; s < DELAY; s++) begin
      if (delay_valid[s-1]) begin
        delay_index[s] <= delay_index[s-1];
        delay_bin[s]   <= delay_bin[s-1];
      end
    end
  end

  // Interpolation coefficients
  // The index never passes 19. The guard only bounds the table read for synthesis.
  function automatic logic [INDEX_W-1:0] in_table(input logic [INDEX_W-1:0] value);
    return (value < INDEX_W'(NUM_DATA_BINS)) ? value : '0;
  endfunction

  logic                        coef_valid;
  logic        [  INDEX_W-1:0] coef_index;
  blx_bin_t                    coef_bin;
  logic signed [EQ_COEF_W-1:0] coef_re    [NUM_PILOTS];
  logic signed [EQ_COEF_W-1:0] coef_im    [NUM_PILOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) coef_valid <= 1'b0;
    else coef_valid <= delay_valid[DELAY-1];
  end

  always_ff @(posedge clk) begin
    if (delay_valid[DELAY-1]) begin
      coef_index <= delay_index[DELAY-1];
      coef_bin   <= delay_bin[DELAY-1];
      for (int p = 0; p < NUM_PILOTS; p++) begin
        coef_re[p] <= EQ_INTERP_RE[in_table(delay_index[DELAY-1])][p];
        coef_im[p] <= EQ_INTERP_IM[in_table(delay_index[DELAY-1])][p];
      end
    end
  end

  // Stage valids and side data
  logic     [STAGES-1:0] stage_valid;
  side_t                 side        [    STAGES];
  blx_bin_t              stage_bin   [BIN_STAGES];
  side_t                 side_in;

  assign side_in = '{
          first: (coef_index == '0),
          last: (coef_index == INDEX_W'(NUM_DATA_BINS - 1)),
          antenna: prep_bin_symbol.antenna,
          recip: prep_bin_symbol.recip,
          c_shift: prep_bin_symbol.c_shift,
          u_shift: prep_bin_symbol.u_shift,
          hdr: prep_bin_symbol.hdr
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[STAGES-2:0], coef_valid};
  end

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      side[0]      <= side_in;
      stage_bin[0] <= coef_bin;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (stage_valid[s-1]) side[s] <= side[s-1];
    end
    for (int s = 1; s < BIN_STAGES; s++) begin
      if (stage_valid[s-1]) stage_bin[s] <= stage_bin[s-1];
    end
  end

  // Interpolation 1: coefficient times pilot
  logic signed [PROD_W-1:0] prod_rr_i1[NUM_PILOTS];
  logic signed [PROD_W-1:0] prod_ii_i1[NUM_PILOTS];
  logic signed [PROD_W-1:0] prod_ri_i1[NUM_PILOTS];
  logic signed [PROD_W-1:0] prod_ir_i1[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (coef_valid) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        prod_rr_i1[p] <= coef_re[p] * prep_bin_symbol.pilot[p].re;
        prod_ii_i1[p] <= coef_im[p] * prep_bin_symbol.pilot[p].im;
        prod_ri_i1[p] <= coef_re[p] * prep_bin_symbol.pilot[p].im;
        prod_ir_i1[p] <= coef_im[p] * prep_bin_symbol.pilot[p].re;
      end
    end
  end

  // Interpolation 2: complex products
  logic signed [PILOT_SUM_W-1:0] pilot_re_i2[NUM_PILOTS];
  logic signed [PILOT_SUM_W-1:0] pilot_im_i2[NUM_PILOTS];

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int p = 0; p < NUM_PILOTS; p++) begin
        pilot_re_i2[p] <= PILOT_SUM_W'(prod_rr_i1[p]) - PILOT_SUM_W'(prod_ii_i1[p]);
        pilot_im_i2[p] <= PILOT_SUM_W'(prod_ri_i1[p]) + PILOT_SUM_W'(prod_ir_i1[p]);
      end
    end
  end

  // Interpolation 3: pairs
  logic signed [PAIR_SUM_W-1:0] pair_re_i3[2];
  logic signed [PAIR_SUM_W-1:0] pair_im_i3[2];

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int h = 0; h < 2; h++) begin
        pair_re_i3[h] <= PAIR_SUM_W'(pilot_re_i2[2*h]) + PAIR_SUM_W'(pilot_re_i2[2*h+1]);
        pair_im_i3[h] <= PAIR_SUM_W'(pilot_im_i2[2*h]) + PAIR_SUM_W'(pilot_im_i2[2*h+1]);
      end
    end
  end

  // Interpolation 4: channel estimate, rounded half up
  logic signed [TOTAL_W-1:0] total_re;
  logic signed [TOTAL_W-1:0] total_im;
  logic signed [ EQ_H_W-1:0] h_re_i4;
  logic signed [ EQ_H_W-1:0] h_im_i4;

  assign total_re = TOTAL_W'(pair_re_i3[0]) + TOTAL_W'(pair_re_i3[1]) +
                    TOTAL_W'(1 <<< (EQ_COEF_FRAC - 1));
  assign total_im = TOTAL_W'(pair_im_i3[0]) + TOTAL_W'(pair_im_i3[1]) +
                    TOTAL_W'(1 <<< (EQ_COEF_FRAC - 1));

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      h_re_i4 <= EQ_H_W'(total_re >>> EQ_COEF_FRAC);
      h_im_i4 <= EQ_H_W'(total_im >>> EQ_COEF_FRAC);
    end
  end

  // Weight 1: H times the noise reciprocal
  logic signed [WEIGHT_PROD_W-1:0] weight_re_g1;
  logic signed [WEIGHT_PROD_W-1:0] weight_im_g1;
  logic signed [       EQ_H_W-1:0] h_re_g1;
  logic signed [       EQ_H_W-1:0] h_im_g1;
  logic signed [     EQ_RECIP_W:0] recip_signed;

  assign recip_signed = $signed({1'b0, side[3].recip});

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      weight_re_g1 <= h_re_i4 * recip_signed;
      weight_im_g1 <= h_im_i4 * recip_signed;
      h_re_g1      <= h_re_i4;
      h_im_g1      <= h_im_i4;
    end
  end

  // Weight 2: G = H y / 2^15, rounded half up
  logic signed [WEIGHT_PROD_W-1:0] weight_re_round;
  logic signed [WEIGHT_PROD_W-1:0] weight_im_round;
  logic signed [       EQ_H_W-1:0] g_re_g2;
  logic signed [       EQ_H_W-1:0] g_im_g2;
  logic signed [       EQ_H_W-1:0] h_re_g2;
  logic signed [       EQ_H_W-1:0] h_im_g2;

  assign weight_re_round = weight_re_g1 + WEIGHT_PROD_W'(1 <<< (EQ_RECIP_FRAC - 1));
  assign weight_im_round = weight_im_g1 + WEIGHT_PROD_W'(1 <<< (EQ_RECIP_FRAC - 1));

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      g_re_g2 <= EQ_H_W'(weight_re_round >>> EQ_RECIP_FRAC);
      g_im_g2 <= EQ_H_W'(weight_im_round >>> EQ_RECIP_FRAC);
      h_re_g2 <= h_re_g1;
      h_im_g2 <= h_im_g1;
    end
  end

  // Products 1
  localparam int CSI_PROD_W = EQ_CINT_W - 1;
  localparam int SIG_PROD_W = EQ_H_W + BIN_W;

  logic signed [CSI_PROD_W-1:0] csi_re_p1;
  logic signed [CSI_PROD_W-1:0] csi_im_p1;
  logic signed [SIG_PROD_W-1:0] sig_rr_p1;
  logic signed [SIG_PROD_W-1:0] sig_ii_p1;
  logic signed [SIG_PROD_W-1:0] sig_ri_p1;
  logic signed [SIG_PROD_W-1:0] sig_ir_p1;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      csi_re_p1 <= CSI_PROD_W'(g_re_g2 * h_re_g2);
      csi_im_p1 <= CSI_PROD_W'(g_im_g2 * h_im_g2);
      sig_rr_p1 <= g_re_g2 * stage_bin[5].re;
      sig_ii_p1 <= g_im_g2 * stage_bin[5].im;
      sig_ri_p1 <= g_re_g2 * stage_bin[5].im;
      sig_ir_p1 <= g_im_g2 * stage_bin[5].re;
    end
  end

  // Products 2: c_int = Re(conj(G) H), u_int = conj(G) Y
  logic        [EQ_CINT_W-1:0] c_int_p2;
  logic signed [EQ_UINT_W-1:0] u_re_p2;
  logic signed [EQ_UINT_W-1:0] u_im_p2;

  // G has the sign of H or is zero in each component, so both products are never negative.
  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      c_int_p2 <= EQ_CINT_W'(csi_re_p1) + EQ_CINT_W'(csi_im_p1);
      u_re_p2  <= EQ_UINT_W'(sig_rr_p1) + EQ_UINT_W'(sig_ii_p1);
      u_im_p2  <= EQ_UINT_W'(sig_ri_p1) - EQ_UINT_W'(sig_ir_p1);
    end
  end

  // Scale 1: joint scale-down and the final shifts
  logic        [ EQ_CINT_W-1:0] c_int_f1;
  logic signed [ EQ_UINT_W-1:0] u_re_f1;
  logic signed [ EQ_UINT_W-1:0] u_im_f1;
  logic        [EQ_SCALE_W-1:0] scale_f1;
  logic signed [EQ_SHIFT_W-1:0] c_move_f1;
  logic signed [EQ_SHIFT_W-1:0] u_move_f1;
  logic signed [  EQ_SHIFT_W:0] excess;
  logic        [EQ_SCALE_W-1:0] scale;

  assign excess = (EQ_SHIFT_W + 1)'($signed(
      {1'b0, eq_bitlen(64'(c_int_p2))}
  )) + (EQ_SHIFT_W + 1)'(side[7].c_shift) - (EQ_SHIFT_W + 1)'(EQ_TERM_C_LIMIT_BITS);
  assign scale = (excess > 0) ? EQ_SCALE_W'(excess) : '0;

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      c_int_f1  <= c_int_p2;
      u_re_f1   <= u_re_p2;
      u_im_f1   <= u_im_p2;
      scale_f1  <= scale;
      c_move_f1 <= side[7].c_shift - EQ_SHIFT_W'(scale) + EQ_SHIFT_W'(1);
      u_move_f1 <= side[7].u_shift - EQ_SHIFT_W'(scale) + EQ_SHIFT_W'(1);
    end
  end

  // Scale 2: shift to one fraction bit more than needed, saturating
  function automatic logic signed [SHIFT_WIDE_W-1:0] shift_by(
      input logic signed [SHIFT_WIDE_W-1:0] value, input logic signed [EQ_SHIFT_W-1:0] move);
    if (move >= 0) return value <<< move;
    return value >>> (-move);
  endfunction

  function automatic logic signed [U_PRE_W-1:0] clamp_u(
      input logic signed [SHIFT_WIDE_W-1:0] value);
    localparam logic signed [SHIFT_WIDE_W-1:0] Max = (64'sd1 <<< EQ_TERM_U_W) - 64'sd2;
    localparam logic signed [SHIFT_WIDE_W-1:0] Min = -(64'sd1 <<< EQ_TERM_U_W);
    if (value > Max) return U_PRE_W'(Max);
    if (value < Min) return U_PRE_W'(Min);
    return U_PRE_W'(value);
  endfunction

  logic        [   C_PRE_W-1:0] c_pre_f2;
  logic signed [   U_PRE_W-1:0] u_re_pre_f2;
  logic signed [   U_PRE_W-1:0] u_im_pre_f2;
  logic        [EQ_SCALE_W-1:0] scale_f2;

  // The left move is bounded by the scale-down, so c never overflows here.
  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      c_pre_f2    <= C_PRE_W'(shift_by(SHIFT_WIDE_W'(c_int_f1), c_move_f1));
      u_re_pre_f2 <= clamp_u(shift_by(64'(u_re_f1), u_move_f1));
      u_im_pre_f2 <= clamp_u(shift_by(64'(u_im_f1), u_move_f1));
      scale_f2    <= scale_f1;
    end
  end

  // Scale 3: round half up and drop the extra bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bin_term_valid <= 1'b0;
    else bin_term_valid <= stage_valid[9];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      bin_term.csi     <= EQ_TERM_C_W'((c_pre_f2 + 1'b1) >> 1);
      bin_term.re      <= EQ_TERM_U_W'((u_re_pre_f2 + U_PRE_W'(1)) >>> 1);
      bin_term.im      <= EQ_TERM_U_W'((u_im_pre_f2 + U_PRE_W'(1)) >>> 1);
      bin_term.scale   <= scale_f2;
      bin_term_first   <= side[9].first;
      bin_term_last    <= side[9].last;
      bin_term_antenna <= side[9].antenna;
      bin_term_hdr     <= side[9].hdr;
    end
  end

endmodule
