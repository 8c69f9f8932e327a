// Equalizer internal widths, types and helpers
package blx_eq_pkg;
  import blx_pkg::*;

  // Noise estimate, in the units of a sum of |Y|^2 over the 8 null bins
  localparam int EQ_NOISE_W = 39;
  localparam int EQ_NOISE_FLOOR = 64;
  localparam int EQ_COUNT_W = 4;

  // Bit length of the estimate that the stream's last restart replaced, 0 to 39
  localparam int EQ_CARRIED_W = $clog2(EQ_NOISE_W + 1);

  // Pilots: LS values, stored references and normalized mantissas
  localparam int EQ_LS_W = RAW_BIN_W + 1;
  localparam int EQ_REF_W = RAW_BIN_W + 2;
  localparam int EQ_PM_W = 16;
  localparam int EQ_PM_LIMIT_BITS = 14;
  localparam int EQ_PEXP_W = 3;
  localparam int EQ_COEF_W = 16;
  localparam int EQ_COEF_FRAC = 14;

  // Newton-Raphson reciprocal
  localparam int EQ_RECIP_W = 16;
  localparam int EQ_RECIP_FRAC = 15;
  localparam int EQ_LEAD_W = 6;
  localparam int EQ_SEED_INDEX_W = 7;
  localparam int EQ_RECIP_LATENCY = 5;

  // Per-bin channel, weight and products
  localparam int EQ_H_W = 18;
  localparam int EQ_CINT_W = 34;
  localparam int EQ_UINT_W = 34;

  // Per-antenna terms and combined terms, fixed point with EQ_FRAC fraction bits
  localparam int EQ_FRAC = 12;
  localparam int EQ_TERM_C_LIMIT_BITS = 28;
  localparam int EQ_TERM_C_W = 29;
  localparam int EQ_TERM_U_W = 34;
  localparam int EQ_SCALE_W = 5;
  localparam int EQ_SHIFT_W = 8;
  localparam int EQ_COMB_C_W = EQ_TERM_C_W + 1;
  localparam int EQ_COMB_U_W = EQ_TERM_U_W + 1;

  // MMSE
  localparam int EQ_DEN_W = EQ_COMB_C_W + 1;
  localparam int EQ_NUM_W = 20;
  localparam int EQ_NUM_LEAD = 15;

  // Common phase step, a unit phasor with EQ_STEP_FRAC fraction bits
  localparam int EQ_STEP_W = 16;
  localparam int EQ_STEP_FRAC = 14;
  localparam int EQ_ANGLE_W = 16;
  localparam int EQ_STEADY_MIN = 16362;

  // Decision-directed channel tracking: the per-bin state, its RAM, the predicted turn and the
  // components of 1/X in 14 fraction bits
  localparam int EQ_TRACK_W = 18;
  localparam int EQ_TRACK_WORDS = NUM_STREAMS * NUM_DATA_BINS;
  localparam int EQ_TRACK_ADDR_W = $clog2(EQ_TRACK_WORDS);
  localparam int EQ_TURN_INDEX_W = 10;
  localparam int EQ_INVERSE_W = 16;
  localparam logic [EQ_INVERSE_W-1:0] EQ_INVERSE_QPSK = 16'd11585;
  localparam logic [EQ_INVERSE_W-1:0] EQ_INVERSE_INNER = 16'd25905;
  localparam logic [EQ_INVERSE_W-1:0] EQ_INVERSE_NEAR = 16'd5181;
  localparam logic [EQ_INVERSE_W-1:0] EQ_INVERSE_FAR = 16'd15543;
  localparam logic [EQ_INVERSE_W-1:0] EQ_INVERSE_OUTER = 16'd8635;

  // CPE and pilot SNR
  localparam int EQ_CORR_W = 42;
  localparam int EQ_PPOW_W = 38;
  localparam int EQ_SNR_FRAC = 6;

  // Pipeline placement, in cycles
  localparam int EQ_DATA_DELAY = 8;
  localparam int EQ_PREP_PIPE_W = 12;

  // Decision levels in Q15: QPSK, the 16-QAM inner point, the 16-QAM threshold and outer point
  localparam int EQ_LEVEL_W = 15;
  localparam int EQ_LEVEL_FRAC = 15;
  localparam logic [EQ_LEVEL_W-1:0] EQ_LEVEL_QPSK = 15'd23170;
  localparam logic [EQ_LEVEL_W-1:0] EQ_LEVEL_INNER = 15'd10362;
  localparam logic [EQ_LEVEL_W-1:0] EQ_LEVEL_MID = 15'd20724;
  localparam logic [EQ_LEVEL_W-1:0] EQ_LEVEL_OUTER = 15'd31086;

  // Decision error and its limit
  localparam int EQ_DEC_C_W = 16;
  localparam int EQ_DEC_N_W = 19;
  localparam int EQ_DEC_E_W = 14;
  localparam int EQ_DEC_SHIFT_W = 4;
  localparam int EQ_FACTOR_W = 14;
  localparam int EQ_FACTOR_FRAC = 12;
  localparam int EQ_FACTOR_CLASSES = 3;

  // Burst judgement: more than EQ_BURST_RUN bursts in a row restart the noise estimate
  localparam int EQ_RUN_W = 2;
  localparam int EQ_BURST_RUN = 3;

  typedef struct packed {
    logic signed [EQ_LS_W-1:0] re;
    logic signed [EQ_LS_W-1:0] im;
  } blx_eq_ls_t;

  typedef struct packed {
    logic signed [EQ_REF_W-1:0] re;
    logic signed [EQ_REF_W-1:0] im;
  } blx_eq_ref_t;

  typedef struct packed {
    logic signed [EQ_PM_W-1:0] re;
    logic signed [EQ_PM_W-1:0] im;
  } blx_eq_pm_t;

  // Per-stream state carried from one symbol of a hop to the next. The smoothed pilots feed the
  // interpolation and the previous symbol's own LS values feed the common-phase correlation. The
  // burst run, the seeded bit and the carried length belong to the erasure.
  typedef struct packed {
    logic [EQ_NOISE_W-1:0]        noise;
    logic [EQ_COUNT_W-1:0]        count;
    blx_eq_ref_t [NUM_PILOTS-1:0] pilot;
    blx_eq_ls_t [NUM_PILOTS-1:0]  previous;
    logic [EQ_RUN_W-1:0]          run;
    logic                         seeded;
    logic [EQ_CARRIED_W-1:0]      carried;
  } blx_eq_state_t;

  // Settings of the bin test for one symbol
  typedef struct packed {
    logic                     mod16;
    logic                     enable;
    logic [ERASE_SHIFT_W-1:0] shift;
  } blx_eq_test_t;

  // Erasure controls that travel with the bins of a symbol
  typedef struct packed {
    blx_eq_test_t test;
    logic         burst;
  } blx_eq_erase_t;

  // Hard decision on one component pair: sign and outer level of each
  typedef struct packed {
    logic re_negative;
    logic re_outer;
    logic im_negative;
    logic im_outer;
  } blx_eq_point_t;

  // One antenna symbol as captured from the estimation beats
  typedef struct packed {
    logic [EQ_NOISE_W-1:0]       noise_sum;
    blx_eq_ls_t [NUM_PILOTS-1:0] ls;
    logic [EXP_W-1:0]            bin_exp;
    logic                        antenna;
    blx_fft_job_t                job;
  } blx_eq_capture_t;

  // What the bin path needs of one antenna symbol besides its pilots
  typedef struct packed {
    logic [EQ_RECIP_W-1:0]        recip;
    logic signed [EQ_SHIFT_W-1:0] c_shift;
    logic signed [EQ_SHIFT_W-1:0] u_shift;
    logic                         antenna;
    blx_sym_hdr_t                 hdr;
    blx_eq_erase_t                erase;
  } blx_eq_sym_t;

  // What the CPE and statistics outputs name of a job, and whether it follows the link's last job
  typedef struct packed {
    logic [LINK_W-1:0]   link;
    logic [EPOCH_W-1:0]  epoch;
    logic [HOP_W-1:0]    hop;
    logic [SYMBOL_W-1:0] symbol;
    logic                first_of_hop;
    logic                follows;
    logic                burst;
    logic                blind;
    logic                lost;
  } blx_eq_job_id_t;

  // Common phase step of a link as measured on its last job, with the angle that channel tracking
  // predicts its turn from
  typedef struct packed {
    logic signed [EQ_STEP_W-1:0] re;
    logic signed [EQ_STEP_W-1:0] im;
    logic                        valid;
    logic                        steady;
    logic [SYMBOL_W-1:0]         symbol;
    logic                        burst;
    logic [EQ_ANGLE_W-1:0]       angle;
  } blx_eq_step_t;

  // Tracked channel of one data bin, in units of 2^e_G of the raw FFT units
  typedef struct packed {
    logic signed [EQ_TRACK_W-1:0] re;
    logic signed [EQ_TRACK_W-1:0] im;
  } blx_eq_track_t;

  // Right shift that takes m / X of a data bin to the units of its symbol's pilot channel,
  // 14 + e_P - E, from 7 to 19
  localparam int EQ_TRACK_DROP_W = 5;

  // What the tracking update takes of one antenna symbol's data bin
  typedef struct packed {
    logic signed [BIN_W-1:0]      mant_re;
    logic signed [BIN_W-1:0]      mant_im;
    blx_eq_track_t                base;
    logic [EQ_PEXP_W-1:0]         pilot_exp;
    logic [EQ_TRACK_DROP_W-1:0]   drop;
  } blx_eq_track_bin_t;

  // What the tracking update takes of the job, the same for both antennas
  typedef struct packed {
    logic [LINK_W-1:0]            link;
    logic [4:0]                   index;
    logic                         enable;
    logic [TRACK_SHIFT_W-1:0]     shift;
    logic                         mod16;
    logic                         state_valid;
  } blx_eq_track_job_t;

  // Operand copies of the tracking update's complex products (rr, ii, ri and ir), and of the pieces
  // that each product is formed in
  localparam int EQ_TRACK_PRODUCTS = 4;
  localparam int EQ_TRACK_CORR_PIECES = 4;
  localparam int EQ_TRACK_TURN_COPIES = 6;

  typedef logic [EQ_TRACK_PRODUCTS-1:0][EQ_TRACK_CORR_PIECES-1:0][EQ_TRACK_W-1:0]
      blx_eq_track_corr_copies_t;
  typedef logic [EQ_TRACK_PRODUCTS-1:0][EQ_TRACK_TURN_COPIES-1:0][EQ_STEP_W-1:0]
      blx_eq_track_turn_copies_t;

  // A bin waiting in the tracking update for its job's turn: per antenna its D, the base of its
  // update and its pilot exponent
  typedef struct packed {
    blx_eq_track_t        implied;
    blx_eq_track_t        base;
    logic [EQ_PEXP_W-1:0] pilot_exp;
  } blx_eq_track_wait_t;

  typedef struct packed {
    blx_eq_track_job_t job;
    logic              burst;
    logic              erased;
  } blx_eq_track_wait_job_t;

  // Per-antenna bin terms: csi = |H|^2/s2, signal = conj(H) Y / s2, both scaled down by 2^scale
  typedef struct packed {
    logic [EQ_TERM_C_W-1:0]        csi;
    logic signed [EQ_TERM_U_W-1:0] re;
    logic signed [EQ_TERM_U_W-1:0] im;
    logic [EQ_SCALE_W-1:0]         scale;
  } blx_eq_term_t;

  typedef struct packed {
    logic [EQ_COMB_C_W-1:0]        csi;
    logic signed [EQ_COMB_U_W-1:0] re;
    logic signed [EQ_COMB_U_W-1:0] im;
  } blx_eq_comb_t;

  // Bit length or leading zeros of a 64-bit word, 0 to 64
  localparam int EQ_LENGTH_W = 7;

  // Leading zeros of a 64-bit word (64 for zero). Groups of bits are merged pairwise in six levels,
  // because a scan over the bits would be built as a chain of 64 selects.
  function automatic logic [EQ_LENGTH_W-1:0] eq_leading_zeros(input logic [63:0] value);
    logic [EQ_LENGTH_W-1:0] count[64];
    logic                   empty[64];
    for (int i = 0; i < 64; i++) begin
      empty[i] = !value[63-i];
      count[i] = EQ_LENGTH_W'(empty[i]);
    end
    for (int level = 1; level <= 6; level++) begin
      for (int group = 0; group < (64 >> level); group++) begin
        count[group] = empty[2*group] ? EQ_LENGTH_W'(1 << (level - 1)) + count[2*group+1] :
            count[2*group];
        empty[group] = empty[2*group] && empty[2*group+1];
      end
    end
    return count[0];
  endfunction

  // Bit length of an unsigned value (0 for zero)
  function automatic logic [EQ_LENGTH_W-1:0] eq_bitlen(input logic [63:0] value);
    return EQ_LENGTH_W'(64) - eq_leading_zeros(value);
  endfunction

  // Bit length of the magnitude that decides whether a signed value fits a narrower word
  function automatic logic [63:0] eq_fit_magnitude(input logic signed [63:0] value);
    return value[63] ? ~value : value;
  endfunction

endpackage
