// One-tap MMSE: divides the combined signal by the combined CSI plus one and passes the CSI on.
// The divisor's reciprocal comes from the Newton-Raphson unit, and the signal is brought to the divisor's
// scale by the divisor's leading-one position before the final multiply. The decision unit's
// verdict arrives with the product, and each job's count of failed bins goes to link statistics.
module blx_mmse
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         comb_mmse_valid,
    input logic         comb_mmse_first,
    input logic         comb_mmse_last,
    input blx_sym_hdr_t comb_mmse_hdr,
    input logic         comb_mmse_burst,
    input blx_eq_comb_t comb_mmse_term,

    // The decision's valid is only checked against the product's, in the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input logic dec_mmse_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic dec_mmse_over,

    output logic         mmse_demap_valid,
    output logic         mmse_demap_first,
    output logic         mmse_demap_last,
    output blx_sym_hdr_t mmse_demap_hdr,
    output blx_eq_bin_t  mmse_demap_bin,

    output logic                    eq_stats_erase_valid,
    output logic [      LINK_W-1:0] eq_stats_erase_link,
    output logic [ERASE_BINS_W-1:0] eq_stats_erase_bins,
    output logic                    eq_stats_erase_burst
);

  localparam int WAIT = EQ_RECIP_LATENCY;
  localparam int SHIFT_WIDE_W = EQ_COMB_U_W + 4;
  localparam int Z_PROD_W = EQ_NUM_W + EQ_RECIP_W + 1;
  localparam int Z_SHIFT = EQ_RECIP_FRAC + EQ_NUM_LEAD - EQ_FRAC;
  localparam int CSI_DROP = EQ_FRAC - EQ_SNR_FRAC;
  localparam int NUM_LOW_W = EQ_NUM_W / 2;
  localparam int NUM_HIGH_W = EQ_NUM_W - NUM_LOW_W;
  localparam int RECIP_LOW_W = EQ_RECIP_W / 2;
  localparam int RECIP_HIGH_W = EQ_RECIP_W - RECIP_LOW_W;
  localparam int PIECES = 4;
  localparam int PIECE_W = NUM_HIGH_W + RECIP_HIGH_W + 1;

  typedef struct packed {
    logic                          first;
    logic                          last;
    logic                          burst;
    blx_sym_hdr_t                  hdr;
    logic [EQ_COMB_C_W-1:0]        csi;
    logic signed [EQ_COMB_U_W-1:0] re;
    logic signed [EQ_COMB_U_W-1:0] im;
  } carry_t;

  typedef struct packed {
    logic         first;
    logic         last;
    logic         burst;
    blx_sym_hdr_t hdr;
  } tag_t;

  typedef struct packed {
    logic                 left;
    logic [EQ_LEAD_W-1:0] amount;
  } shift_t;

  // Divisor
  logic                  valid_m1;
  logic   [EQ_DEN_W-1:0] den_m1;
  carry_t                carry_m1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m1 <= 1'b0;
    else valid_m1 <= comb_mmse_valid;
  end

  always_ff @(posedge clk) begin
    if (comb_mmse_valid) begin
      den_m1 <= EQ_DEN_W'(comb_mmse_term.csi) + EQ_DEN_W'(1 << EQ_FRAC);
      carry_m1 <= '{
          first: comb_mmse_first,
          last: comb_mmse_last,
          burst: comb_mmse_burst,
          hdr: comb_mmse_hdr,
          csi: comb_mmse_term.csi,
          re: comb_mmse_term.re,
          im: comb_mmse_term.im
      };
    end
  end

  // Reciprocal of the divisor
  logic                   recip_valid;
  logic [ EQ_RECIP_W-1:0] recip_value;
  logic [EQ_LENGTH_W-1:0] den_zeros;

  assign den_zeros = eq_leading_zeros(64'(den_m1));

  blx_nr_recip #(
      .IN_W(EQ_DEN_W)
  ) u_den_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_m1),
      .in_value (den_m1),
      .in_zeros (den_zeros),
      .out_valid(recip_valid),
      .out_recip(recip_value),
      .out_lead ()
  );

  // Shift of the signal to the divisor's scale
  // The reciprocal's lead register fed both parts' shifters and missed timing in the whole design.
  // We form the shift from den_zeros, as the reciprocal forms its lead, and carry one kept copy per
  // part down the wait pipeline.
  function automatic shift_t signal_shift(input logic [EQ_LEAD_W-1:0] lead);
    if (lead <= EQ_LEAD_W'(EQ_NUM_LEAD)) begin
      return '{left: 1'b1, amount: EQ_LEAD_W'(EQ_NUM_LEAD) - lead};
    end
    return '{left: 1'b0, amount: lead - EQ_LEAD_W'(EQ_NUM_LEAD)};
  endfunction

  logic [EQ_LEAD_W-1:0] den_lead;

  assign den_lead = ~den_zeros[EQ_LEAD_W-1:0];

  logic   [WAIT-1:0] wait_valid;
  carry_t            wait_carry   [WAIT];
  (* keep *)shift_t            wait_shift_re[WAIT];
  (* keep *)shift_t            wait_shift_im[WAIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_valid <= '0;
    else wait_valid <= {wait_valid[WAIT-2:0], valid_m1};
  end

  always_ff @(posedge clk) begin
    if (valid_m1) begin
      wait_carry[0] <= carry_m1;
      wait_shift_re[0] <= signal_shift(den_lead);
      wait_shift_im[0] <= signal_shift(den_lead);
    end
    for (int s = 1; s < WAIT; s++) begin
      if (wait_valid[s-1]) begin
        wait_carry[s] <= wait_carry[s-1];
        wait_shift_re[s] <= wait_shift_re[s-1];
        wait_shift_im[s] <= wait_shift_im[s-1];
      end
    end
  end

  // Signal to the divisor's scale, truncating and saturating
  function automatic logic signed [EQ_NUM_W-1:0] scale_signal(
      input logic signed [EQ_COMB_U_W-1:0] value, input shift_t shift);
    localparam logic signed [SHIFT_WIDE_W-1:0] Max = (1 <<< (EQ_NUM_W - 1)) - 1;
    localparam logic signed [SHIFT_WIDE_W-1:0] Min = -(1 <<< (EQ_NUM_W - 1));
    logic signed [SHIFT_WIDE_W-1:0] moved;
    if (shift.left) begin
      moved = SHIFT_WIDE_W'(value) <<< shift.amount;
    end else begin
      moved = SHIFT_WIDE_W'(value) >>> shift.amount;
    end
    if (moved > Max) return EQ_NUM_W'(Max);
    if (moved < Min) return EQ_NUM_W'(Min);
    return EQ_NUM_W'(moved);
  endfunction

  // Each copy of the signal feeds the pieces of one half of the reciprocal, and each copy of the
  // reciprocal those of one half of the signal
  logic                                   valid_m7;
  tag_t                                   tag_m7;
  (* keep *)logic [            1:0][  EQ_NUM_W-1:0] num_re_m7;
  (* keep *)logic [            1:0][  EQ_NUM_W-1:0] num_im_m7;
  (* keep *)logic [            1:0][EQ_RECIP_W-1:0] recip_re_m7;
  (* keep *)logic [            1:0][EQ_RECIP_W-1:0] recip_im_m7;
  logic [      CSI_W-1:0]                 csi_m7;
  logic [EQ_COMB_C_W-1:0]                 csi_rounded;

  assign csi_rounded = (wait_carry[WAIT-1].csi + EQ_COMB_C_W'(1 << (CSI_DROP - 1))) >> CSI_DROP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m7 <= 1'b0;
    else valid_m7 <= recip_valid;
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      tag_m7 <= '{
          first: wait_carry[WAIT-1].first,
          last: wait_carry[WAIT-1].last,
          burst: wait_carry[WAIT-1].burst,
          hdr: wait_carry[WAIT-1].hdr
      };
      num_re_m7 <= {2{scale_signal(wait_carry[WAIT-1].re, wait_shift_re[WAIT-1])}};
      num_im_m7 <= {2{scale_signal(wait_carry[WAIT-1].im, wait_shift_im[WAIT-1])}};
      recip_re_m7 <= {2{recip_value}};
      recip_im_m7 <= {2{recip_value}};
      csi_m7 <= (csi_rounded > EQ_COMB_C_W'({CSI_W{1'b1}})) ? {CSI_W{1'b1}} : CSI_W'(csi_rounded);
    end
  end

  // Multiply by the reciprocal in four pieces, on a signed high and an unsigned low half of the
  // signal and two unsigned halves of the reciprocal, because a product on half of the signal
  // missed the clock. Piece 2 v + f takes half v of the signal and half f of the reciprocal.
  typedef logic [PIECES-1:0][PIECE_W-1:0] z_pieces_t;

  function automatic z_pieces_t times_recip(input logic [1:0][EQ_NUM_W-1:0] value,
                                            input logic [1:0][EQ_RECIP_W-1:0] recip);
    z_pieces_t                    result;
    logic signed [  NUM_HIGH_W:0] value_piece;
    logic signed [RECIP_HIGH_W:0] recip_piece;
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 2; f++) begin
        value_piece = (v == 1) ? (NUM_HIGH_W + 1)'($signed(value[f][EQ_NUM_W-1:NUM_LOW_W])) :
            $signed({1'b0, value[f][NUM_LOW_W-1:0]});
        recip_piece = (f == 1) ? $signed({1'b0, recip[v][EQ_RECIP_W-1:RECIP_LOW_W]}) :
            $signed({1'b0, recip[v][RECIP_LOW_W-1:0]});
        result[2*v+f] = PIECE_W'(value_piece * recip_piece);
      end
    end
    return result;
  endfunction

  logic                  valid_m8;
  tag_t                  tag_m8;
  z_pieces_t             z_re_m8;
  z_pieces_t             z_im_m8;
  logic      [CSI_W-1:0] csi_m8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_m8 <= 1'b0;
    else valid_m8 <= valid_m7;
  end

  always_ff @(posedge clk) begin
    if (valid_m7) begin
      tag_m8  <= tag_m7;
      z_re_m8 <= times_recip(num_re_m7, recip_re_m7);
      z_im_m8 <= times_recip(num_im_m7, recip_im_m7);
      csi_m8  <= csi_m7;
    end
  end

  // Join the pieces, round half up and saturate to Q3.12
  function automatic logic signed [EQ_W-1:0] round_z(input z_pieces_t pieces);
    localparam logic signed [Z_PROD_W-1:0] Max = (1 <<< (EQ_W - 1)) - 1;
    localparam logic signed [Z_PROD_W-1:0] Min = -(1 <<< (EQ_W - 1));
    logic signed [Z_PROD_W-1:0] rounded;
    rounded = Z_PROD_W'(1 <<< (Z_SHIFT - 1));
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 2; f++) begin
        rounded = rounded +
            (Z_PROD_W'($signed(pieces[2*v+f])) <<< (NUM_LOW_W * v + RECIP_LOW_W * f));
      end
    end
    rounded = rounded >>> Z_SHIFT;
    if (rounded > Max) return EQ_W'(Max);
    if (rounded < Min) return EQ_W'(Min);
    return EQ_W'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mmse_demap_valid <= 1'b0;
    else mmse_demap_valid <= valid_m8;
  end

  always_ff @(posedge clk) begin
    if (valid_m8) begin
      mmse_demap_first      <= tag_m8.first;
      mmse_demap_last       <= tag_m8.last;
      mmse_demap_hdr        <= tag_m8.hdr;
      mmse_demap_bin.re     <= round_z(z_re_m8);
      mmse_demap_bin.im     <= round_z(z_im_m8);
      mmse_demap_bin.csi    <= csi_m8;
      mmse_demap_bin.erased <= tag_m8.burst || dec_mmse_over;
    end
  end

  // Failed bins of the job, reported after its last bin. A burst reports none.
  logic [ERASE_BINS_W-1:0] failed_count;
  logic                    failed_burst;
  logic                    job_done;

  assign job_done = mmse_demap_valid && mmse_demap_last;

  always_ff @(posedge clk) begin
    if (valid_m8) begin
      failed_count <= (tag_m8.first ? '0 : failed_count) + ERASE_BINS_W'(dec_mmse_over);
      failed_burst <= tag_m8.burst;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eq_stats_erase_valid <= 1'b0;
    else eq_stats_erase_valid <= job_done && !mmse_demap_hdr.lost;
  end

  always_ff @(posedge clk) begin
    if (job_done) begin
      eq_stats_erase_link  <= mmse_demap_hdr.link;
      eq_stats_erase_bins  <= failed_burst ? '0 : failed_count;
      eq_stats_erase_burst <= failed_burst;
    end
  end

endmodule
