// Write pass of the tracking update. Each bin waits in a fixed delay, with antenna B's a pass
// longer, until R of its job is known. The pass then turns the bin's base by R and stores
// G' = B + ((D - B) >>> s), or B alone when the bin is erased. The stream's exponent and seeded
// bit are written as its first bin enters the pass.
module blx_eq_track_write
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                         implied_write_valid,
    input blx_eq_track_wait_job_t                       implied_write_job,
    input blx_eq_track_wait_t        [NUM_ANTENNAS-1:0] implied_write_bin,
    input blx_eq_track_turn_copies_t                    angle_write_turn,

    output logic                                ram_write_valid,
    output logic          [EQ_TRACK_ADDR_W-1:0] ram_write_addr,
    output blx_eq_track_t                       ram_write_data,

    output logic                 stream_write_valid,
    output logic [ STREAM_W-1:0] stream_write_index,
    output logic                 stream_write_seeded,
    output logic [EQ_PEXP_W-1:0] stream_write_exp
);

  localparam int CORDIC_STAGES = 14;
  // Cycles from a bin's D to its write pass: the rest of the job's decisions, the correlation,
  // normalization, CORDIC, reciprocal and scaling of R
  localparam int CORDIC_LATENCY = CORDIC_STAGES + 3;
  localparam int WAIT = (NUM_DATA_BINS - 1) + 6 + 2 + CORDIC_LATENCY + EQ_RECIP_LATENCY + 4;
  localparam int WAIT_B = WAIT + NUM_DATA_BINS;
  localparam int WAIT_LAST = (NUM_ANTENNAS == 2) ? WAIT_B : WAIT;
  localparam int PRODUCTS = EQ_TRACK_PRODUCTS;

  logic                                         valid_u5;
  blx_eq_track_wait_job_t                       job_u5;
  blx_eq_track_wait_t        [NUM_ANTENNAS-1:0] bin_u5;
  blx_eq_track_turn_copies_t                    turn;

  assign valid_u5 = implied_write_valid;
  assign job_u5   = implied_write_job;
  assign bin_u5   = implied_write_bin;
  assign turn     = angle_write_turn;

  // Wait for R. Antenna B's bins wait a pass longer, so that the pass writes A's bins, then B's.
  // Stage k holds a bin k cycles after its D.
  logic                   wait_valid[1:WAIT_LAST];
  blx_eq_track_wait_job_t wait_job  [1:WAIT_LAST];
  blx_eq_track_wait_t     wait_a    [     1:WAIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= WAIT_LAST; k++) wait_valid[k] <= 1'b0;
    end else begin
      wait_valid[1] <= valid_u5;
      for (int k = 2; k <= WAIT_LAST; k++) wait_valid[k] <= wait_valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_u5) begin
      wait_job[1] <= job_u5;
      wait_a[1]   <= bin_u5[0];
    end
    for (int k = 2; k <= WAIT_LAST; k++) begin
      if (wait_valid[k-1]) wait_job[k] <= wait_job[k-1];
    end
    for (int k = 2; k <= WAIT; k++) begin
      if (wait_valid[k-1]) wait_a[k] <= wait_a[k-1];
    end
  end

  // The single build has no antenna B
  logic               pass_b;
  blx_eq_track_wait_t pass_b_bin;

  if (NUM_ANTENNAS == 2) begin : g_wait_b
    blx_eq_track_wait_t wait_b[1:WAIT_B];

    always_ff @(posedge clk) begin
      if (valid_u5) wait_b[1] <= bin_u5[NUM_ANTENNAS-1];
      for (int k = 2; k <= WAIT_B; k++) begin
        if (wait_valid[k-1]) wait_b[k] <= wait_b[k-1];
      end
    end

    assign pass_b     = wait_valid[WAIT_LAST];
    assign pass_b_bin = wait_b[WAIT_B];
  end else begin : g_wait_single
    assign pass_b     = 1'b0;
    assign pass_b_bin = '0;
  end

  // Pass: B = G_t R in six partial products each, on a signed high and an unsigned low half of
  // G_t and on a signed high part and two unsigned parts of TURN_LOW_W bits of R, because a
  // product on half of R missed the clock
  localparam int TURN_LOW_W = 6;
  localparam int BASE_LOW_W = EQ_TRACK_W / 2;
  localparam int BASE_HIGH_W = EQ_TRACK_W - BASE_LOW_W;
  localparam int PIECES = 6;
  localparam int TURN_PIECE_W = BASE_HIGH_W + TURN_LOW_W + 2;
  localparam int TURN_SUM_W = EQ_TRACK_W + EQ_STEP_W + 1;
  localparam logic signed [TURN_SUM_W-1:0] TURN_HALF = TURN_SUM_W'(1 <<< (EQ_STEP_FRAC - 1));

  function automatic logic signed [TURN_PIECE_W-1:0] turn_piece(
      input logic [EQ_TRACK_W-1:0] value, input logic [EQ_STEP_W-1:0] factor, input int value_part,
      input int factor_part);
    logic signed [BASE_HIGH_W:0] value_piece;
    logic signed [ TURN_LOW_W:0] factor_piece;
    value_piece = (value_part == 1) ? (BASE_HIGH_W + 1)'($signed(value[EQ_TRACK_W-1:BASE_LOW_W])) :
        $signed({1'b0, value[BASE_LOW_W-1:0]});
    factor_piece = (factor_part == 2) ? (TURN_LOW_W + 1)'($signed(factor[EQ_STEP_W-1:2*TURN_LOW_W]))
        : $signed({1'b0, factor[TURN_LOW_W*factor_part+:TURN_LOW_W]});
    return TURN_PIECE_W'(value_piece * factor_piece);
  endfunction

  function automatic logic signed [TURN_SUM_W-1:0] turn_joined(
      input logic signed [TURN_PIECE_W-1:0] pieces[PIECES]);
    logic signed [TURN_SUM_W-1:0] sum;
    sum = '0;
    for (int v = 0; v < 2; v++) begin
      for (int f = 0; f < 3; f++) begin
        sum = sum + (TURN_SUM_W'(pieces[3*v+f]) <<< (BASE_LOW_W * v + TURN_LOW_W * f));
      end
    end
    return sum;
  endfunction

  logic                   pass_a;
  blx_eq_track_wait_t     pass_bin;
  blx_eq_track_wait_job_t pass_job;

  assign pass_a   = wait_valid[WAIT];
  assign pass_bin = pass_b ? pass_b_bin : wait_a[WAIT];
  assign pass_job = pass_b ? wait_job[WAIT_LAST] : wait_job[WAIT];

  // Only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pass_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_first = pass_a && (wait_job[WAIT].job.index == '0);

  // Pass 0: the bin out of its wait, with a copy of its base for each part of each product. The
  // stream's exponent and seeded bit are written with its first bin, since the stream's next
  // symbol reads them at its exponent beat, and its words only from its first data beat on.
  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) return {link[LINK_W-2:0], antenna};
    return link;
  endfunction

  logic                                                              pass_valid_w0;
  logic                                                              pass_antenna_w0;
  blx_eq_track_wait_t                                                pass_bin_w0;
  blx_eq_track_wait_job_t                                            pass_job_w0;
  (* keep *)logic                   [PRODUCTS-1:0][PIECES-1:0][EQ_TRACK_W-1:0] pass_base_w0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_w0      <= 1'b0;
      stream_write_valid <= 1'b0;
    end else begin
      pass_valid_w0 <= pass_a || pass_b;
      stream_write_valid <= (pass_a || pass_b) && pass_job.job.enable && (pass_job.job.index == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (pass_a || pass_b) begin
      pass_antenna_w0 <= pass_b;
      pass_bin_w0 <= pass_bin;
      pass_job_w0 <= pass_job;
      pass_base_w0 <= {
        {PIECES{pass_bin.base.im}},
        {PIECES{pass_bin.base.re}},
        {PIECES{pass_bin.base.im}},
        {PIECES{pass_bin.base.re}}
      };
      stream_write_index <= stream_of(pass_job.job.link, pass_b);
      stream_write_seeded <= !pass_job.burst;
      stream_write_exp <= pass_bin.pilot_exp;
    end
  end

  // Pass 1: the pieces of the products rr, ii, ri and ir
  logic                                      pass_valid_wp;
  logic                                      pass_antenna_wp;
  blx_eq_track_wait_t                        pass_bin_wp;
  blx_eq_track_wait_job_t                    pass_job_wp;
  logic signed            [TURN_PIECE_W-1:0] pieces_wp       [PRODUCTS][PIECES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_wp <= 1'b0;
    else pass_valid_wp <= pass_valid_w0;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w0) begin
      pass_antenna_wp <= pass_antenna_w0;
      pass_bin_wp     <= pass_bin_w0;
      pass_job_wp     <= pass_job_w0;
      for (int p = 0; p < PRODUCTS; p++) begin
        for (int v = 0; v < 2; v++) begin
          for (int f = 0; f < 3; f++) begin
            pieces_wp[p][3*v+f] <= turn_piece(pass_base_w0[p][3*v+f], turn[p][3*v+f], v, f);
          end
        end
      end
    end
  end

  // Pass 2: the products joined from their pieces
  logic                                    pass_valid_w1;
  logic                                    pass_antenna_w1;
  blx_eq_track_wait_t                      pass_bin_w1;
  blx_eq_track_wait_job_t                  pass_job_w1;
  logic signed            [TURN_SUM_W-1:0] product_w1      [PRODUCTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w1 <= 1'b0;
    else pass_valid_w1 <= pass_valid_wp;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_wp) begin
      pass_antenna_w1 <= pass_antenna_wp;
      pass_bin_w1     <= pass_bin_wp;
      pass_job_w1     <= pass_job_wp;
      for (int p = 0; p < PRODUCTS; p++) product_w1[p] <= turn_joined(pieces_wp[p]);
    end
  end

  // Pass 3: complex sums, rounded half up
  logic                                    pass_valid_w2;
  logic                                    pass_antenna_w2;
  // The pass carries the bin and its job whole, and its later stages use parts of them
  /* verilator lint_off UNUSEDSIGNAL */
  blx_eq_track_wait_t                      pass_bin_w2;
  /* verilator lint_on UNUSEDSIGNAL */
  blx_eq_track_wait_job_t                  pass_job_w2;
  logic signed            [TURN_SUM_W-1:0] turned_re_w2;
  logic signed            [TURN_SUM_W-1:0] turned_im_w2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w2 <= 1'b0;
    else pass_valid_w2 <= pass_valid_w1;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w1) begin
      pass_antenna_w2 <= pass_antenna_w1;
      pass_bin_w2     <= pass_bin_w1;
      pass_job_w2     <= pass_job_w1;
      turned_re_w2    <= product_w1[0] - product_w1[1] + TURN_HALF;
      turned_im_w2    <= product_w1[2] + product_w1[3] + TURN_HALF;
    end
  end

  // Pass 4: B, saturated, or the pilot channel itself when the state was not valid for the job
  function automatic logic signed [EQ_TRACK_W-1:0] saturate_turned(
      input logic signed [TURN_SUM_W-1:0] value);
    localparam logic signed [TURN_SUM_W-1:0] Max = (1 <<< (EQ_TRACK_W - 1)) - 1;
    localparam logic signed [TURN_SUM_W-1:0] Min = -(1 <<< (EQ_TRACK_W - 1));
    logic signed [TURN_SUM_W-1:0] moved;
    moved = value >>> EQ_STEP_FRAC;
    if (moved > Max) return EQ_TRACK_W'(Max);
    if (moved < Min) return EQ_TRACK_W'(Min);
    return EQ_TRACK_W'(moved);
  endfunction

  logic                   pass_valid_w3;
  logic                   pass_antenna_w3;
  blx_eq_track_t          implied_w3;
  // The pass carries the bin and its job whole, and its later stages use parts of them
  /* verilator lint_off UNUSEDSIGNAL */
  blx_eq_track_wait_job_t pass_job_w3;
  /* verilator lint_on UNUSEDSIGNAL */
  blx_eq_track_t          start_w3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w3 <= 1'b0;
    else pass_valid_w3 <= pass_valid_w2;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w2) begin
      pass_antenna_w3 <= pass_antenna_w2;
      implied_w3      <= pass_bin_w2.implied;
      pass_job_w3     <= pass_job_w2;
      if (pass_job_w2.job.state_valid) begin
        start_w3.re <= saturate_turned(turned_re_w2);
        start_w3.im <= saturate_turned(turned_im_w2);
      end else begin
        start_w3 <= pass_bin_w2.base;
      end
    end
  end

  // Pass 5: the step from B towards D
  logic                             pass_valid_w4;
  logic                             pass_antenna_w4;
  // The pass carries the bin and its job whole, and its later stages use parts of them
  /* verilator lint_off UNUSEDSIGNAL */
  blx_eq_track_job_t                job_w4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             erased_w4;
  blx_eq_track_t                    start_w4;
  logic signed       [EQ_TRACK_W:0] step_re_w4;
  logic signed       [EQ_TRACK_W:0] step_im_w4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_w4 <= 1'b0;
    else pass_valid_w4 <= pass_valid_w3;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w3) begin
      pass_antenna_w4 <= pass_antenna_w3;
      job_w4          <= pass_job_w3.job;
      erased_w4       <= pass_job_w3.erased;
      start_w4        <= start_w3;
      step_re_w4      <= (EQ_TRACK_W + 1)'(implied_w3.re) - (EQ_TRACK_W + 1)'(start_w3.re);
      step_im_w4      <= (EQ_TRACK_W + 1)'(implied_w3.im) - (EQ_TRACK_W + 1)'(start_w3.im);
    end
  end

  // Pass 6: G' and its write. The new value lies between B and D, so it needs no saturation.

  logic [STREAM_W-1:0] pass_stream;

  assign pass_stream = stream_of(job_w4.link, pass_antenna_w4);

  // The stream and the last word of each pass are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STREAM_W-1:0] ram_write_stream;
  logic                ram_write_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_write_valid <= 1'b0;
    else ram_write_valid <= pass_valid_w4 && job_w4.enable;
  end

  always_ff @(posedge clk) begin
    if (pass_valid_w4) begin
      ram_write_addr <= (EQ_TRACK_ADDR_W'(pass_stream) << 4) +
          (EQ_TRACK_ADDR_W'(pass_stream) << 2) + EQ_TRACK_ADDR_W'(job_w4.index);
      if (erased_w4) begin
        ram_write_data <= start_w4;
      end else begin
        ram_write_data.re <= start_w4.re + EQ_TRACK_W'(step_re_w4 >>> job_w4.shift);
        ram_write_data.im <= start_w4.im + EQ_TRACK_W'(step_im_w4 >>> job_w4.shift);
      end
      ram_write_stream <= pass_stream;
      ram_write_last   <= job_w4.index == 5'(NUM_DATA_BINS - 1);
    end
  end

endmodule
