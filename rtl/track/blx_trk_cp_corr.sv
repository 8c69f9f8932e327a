// Cyclic-prefix correlator for fine timing.
// Each job sends ten samples ahead of its body start and the last ten of its body, per antenna.
// We pair every prefix sample with the sample 32 later and, over the six centre pairs of the early,
// prompt and late prefixes, take the pair energy less the correlation magnitude. That penalty is
// near zero when every pair repeats, so the window with the larger penalty has left the prefix.
module blx_trk_cp_corr
  import blx_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      fft_trk_cp_valid,
    // Epoch and hop are checked by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_cp_beat_t                              fft_trk_cp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      cp_beat_current,
    input  logic signed  [MAX_LINKS-1:0][SHIFT_W-1:0] link_shift,
    output logic                                      cp_vote_valid,
    output logic         [   LINK_W-1:0]              cp_vote_link,
    output logic                                      cp_vote_early,
    output logic                                      cp_vote_late
);

  localparam int CP_SAMPLES = 10;
  localparam int PAIR_W = 2 * SAMPLE_W + 1;
  localparam int ACC_W = PAIR_W + 4;
  localparam int ENERGY_W = PAIR_W + 5;
  localparam int TRUNC_SHIFT = 11;
  localparam int CORDIC_IN_W = ACC_W - TRUNC_SHIFT;
  localparam int PENALTY_W = CORDIC_IN_W + 2;
  localparam int MARGIN_SHIFT = 3;
  localparam int NUM_WINDOWS = 3;
  localparam int WINDOW_PAIRS = 6;
  localparam int EARLY_FIRST = 2;
  localparam int PREFIX_INDEX_W = 4;
  localparam int PREFIX_DEPTH = 1 << PREFIX_INDEX_W;
  localparam int WINDOW_INDEX_W = PREFIX_INDEX_W + 1;
  localparam int PRODUCT_LOW_W = SAMPLE_W / 2;
  localparam int PRODUCT_PART_W = SAMPLE_W + PRODUCT_LOW_W + 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int SUM_RE = 0;
  localparam int SUM_IM = 1;
  localparam int SUM_ENERGY = 2;
  localparam int SUM_KINDS = 3;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int CORDIC_ANGLE_W = 16;

  // Windows in the order their magnitudes leave the CORDIC
  localparam int WINDOW_W = 2;
  localparam logic [WINDOW_W-1:0] WINDOW_EARLY = 2'd0;
  localparam logic [WINDOW_W-1:0] WINDOW_PROMPT = 2'd1;
  localparam logic [WINDOW_W-1:0] WINDOW_LATE = 2'd2;

  // Stage 0: accepted beat and its pair partner
  logic beat_valid;

  assign beat_valid = fft_trk_cp_valid && cp_beat_current;

  // Sixteen entries so that every 4-bit index reads a defined word
  logic [IQ_W-1:0] prefix[MAX_ANTENNAS][PREFIX_DEPTH];
  logic pair_valid_s0;
  logic end_valid_s0;
  logic [LINK_W-1:0] link_s0;
  logic [PREFIX_INDEX_W-1:0] pair_index_s0;
  logic signed [SHIFT_W-1:0] centre_s0;
  logic [IQ_W-1:0] head_s0;
  logic [IQ_W-1:0] tail_s0;
  logic is_tail;
  logic [PREFIX_INDEX_W-1:0] tail_index;
  logic signed [SHIFT_W-1:0] beat_shift;

  assign is_tail = fft_trk_cp.index >= CP_BEAT_INDEX_W'(CP_SAMPLES);
  assign tail_index = PREFIX_INDEX_W'(fft_trk_cp.index - CP_BEAT_INDEX_W'(CP_SAMPLES));
  assign beat_shift = link_shift[fft_trk_cp.link];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s0 <= 1'b0;
      end_valid_s0  <= 1'b0;
    end else begin
      pair_valid_s0 <= beat_valid && is_tail;
      end_valid_s0  <= beat_valid && fft_trk_cp.last;
    end
  end

  // A beat of an old job writes the prefix too, which keeps the epoch and hop compare off the
  // enables of its 768 bits. Every pass writes its ten heads before its tails read them, so such
  // a word is never read.
  always_ff @(posedge clk) begin
    if (fft_trk_cp_valid && !is_tail) begin
      prefix[fft_trk_cp.antenna][fft_trk_cp.index[PREFIX_INDEX_W-1:0]] <= fft_trk_cp.sample;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_trk_cp_valid) begin
      link_s0 <= fft_trk_cp.link;
      pair_index_s0 <= tail_index;
      centre_s0 <= (beat_shift > 0) ? '0 : beat_shift;
      head_s0 <= prefix[fft_trk_cp.antenna][tail_index];
      tail_s0 <= fft_trk_cp.sample;
    end
  end

  // Stage 1: pair products, head times the conjugate of the tail, and squares. Each product is
  // kept as two partial products, of the tail's low half and of its high half, which the next
  // stage adds with the rest of the pair's sum.
  logic pair_valid_s1;
  logic end_valid_s1;
  logic [LINK_W-1:0] link_s1;
  logic in_window_s1[NUM_WINDOWS];
  logic signed [PRODUCT_PART_W-1:0] product_low_s1[4];
  logic signed [PRODUCT_PART_W-1:0] product_high_s1[4];
  logic [PAIR_W-1:0] square_s1[4];
  logic signed [SAMPLE_W-1:0] head_re;
  logic signed [SAMPLE_W-1:0] head_im;
  logic signed [SAMPLE_W-1:0] tail_re;
  logic signed [SAMPLE_W-1:0] tail_im;
  logic signed [PRODUCT_LOW_W:0] tail_re_low;
  logic signed [PRODUCT_LOW_W:0] tail_im_low;
  logic signed [SAMPLE_W-PRODUCT_LOW_W-1:0] tail_re_high;
  logic signed [SAMPLE_W-PRODUCT_LOW_W-1:0] tail_im_high;
  logic signed [WINDOW_INDEX_W-1:0] window_index;

  assign head_re = head_s0[SAMPLE_W-1:0];
  assign head_im = head_s0[IQ_W-1:SAMPLE_W];
  assign tail_re = tail_s0[SAMPLE_W-1:0];
  assign tail_im = tail_s0[IQ_W-1:SAMPLE_W];
  assign tail_re_low = {1'b0, tail_re[PRODUCT_LOW_W-1:0]};
  assign tail_im_low = {1'b0, tail_im[PRODUCT_LOW_W-1:0]};
  assign tail_re_high = tail_re[SAMPLE_W-1:PRODUCT_LOW_W];
  assign tail_im_high = tail_im[SAMPLE_W-1:PRODUCT_LOW_W];
  assign window_index = $signed({1'b0, pair_index_s0}) - WINDOW_INDEX_W'(centre_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s1 <= 1'b0;
      end_valid_s1  <= 1'b0;
    end else begin
      pair_valid_s1 <= pair_valid_s0;
      end_valid_s1  <= end_valid_s0;
    end
  end

  // Window w holds pairs w + 2 to w + 7 counted from the centre
  always_ff @(posedge clk) begin
    if (pair_valid_s0 || end_valid_s0) begin
      link_s1 <= link_s0;
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        in_window_s1[w] <= window_index >= WINDOW_INDEX_W'(EARLY_FIRST + w) &&
            window_index < WINDOW_INDEX_W'(EARLY_FIRST + w + WINDOW_PAIRS);
      end
      product_low_s1[0] <= head_re * tail_re_low;
      product_low_s1[1] <= head_im * tail_im_low;
      product_low_s1[2] <= head_im * tail_re_low;
      product_low_s1[3] <= head_re * tail_im_low;
      product_high_s1[0] <= head_re * tail_re_high;
      product_high_s1[1] <= head_im * tail_im_high;
      product_high_s1[2] <= head_im * tail_re_high;
      product_high_s1[3] <= head_re * tail_im_high;
      square_s1[0] <= PAIR_W'(head_re * head_re);
      square_s1[1] <= PAIR_W'(head_im * head_im);
      square_s1[2] <= PAIR_W'(tail_re * tail_re);
      square_s1[3] <= PAIR_W'(tail_im * tail_im);
    end
  end

  // Stage 2: pair correlation and energy
  logic signed [PAIR_W-1:0] product[4];

  for (genvar index = 0; index < 4; index++) begin : g_product
    assign product[index] = PAIR_W'(product_low_s1[index]) +
        (PAIR_W'(product_high_s1[index]) <<< PRODUCT_LOW_W);
  end

  logic pair_valid_s2;
  logic end_valid_s2;
  logic [LINK_W-1:0] link_s2;
  logic signed [PAIR_W-1:0] pair_re_s2;
  logic signed [PAIR_W-1:0] pair_im_s2;
  logic [PAIR_W+1:0] pair_energy_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s2 <= 1'b0;
      end_valid_s2  <= 1'b0;
    end else begin
      pair_valid_s2 <= pair_valid_s1;
      end_valid_s2  <= end_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_s1 || end_valid_s1) begin
      link_s2 <= link_s1;
      pair_re_s2 <= product[0] + product[1];
      pair_im_s2 <= product[2] - product[3];
      pair_energy_s2 <= (PAIR_W + 2)'(square_s1[0]) + (PAIR_W + 2)'(square_s1[1]) +
          (PAIR_W + 2)'(square_s1[2]) + (PAIR_W + 2)'(square_s1[3]);
    end
  end

  // Stage 3: window sums over the job. They restart with the first pair after a job's last beat.
  logic restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart <= 1'b1;
    end else if (end_valid_s2) begin
      restart <= 1'b1;
    end else if (pair_valid_s2) begin
      restart <= 1'b0;
    end
  end

  // For each sum and window, whether the pair of the next cycle is added and whether it starts
  // the sum anew. One flag of each kind would select about 270 bits, so every sum has its own
  // copy. Without a pair both flags are low and the sums hold.
  (* keep *) logic [NUM_WINDOWS-1:0] window_add_s2[SUM_KINDS];
  (* keep *) logic [NUM_WINDOWS-1:0] window_clear_s2[SUM_KINDS];
  logic restart_next;

  assign restart_next = end_valid_s2 || (restart && !pair_valid_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int kind = 0; kind < SUM_KINDS; kind++) begin
        window_add_s2[kind]   <= '0;
        window_clear_s2[kind] <= '0;
      end
    end else begin
      for (int kind = 0; kind < SUM_KINDS; kind++) begin
        for (int w = 0; w < NUM_WINDOWS; w++) begin
          window_add_s2[kind][w]   <= pair_valid_s1 && in_window_s1[w];
          window_clear_s2[kind][w] <= pair_valid_s1 && restart_next;
        end
      end
    end
  end

  logic end_valid_s3;
  logic [LINK_W-1:0] link_s3;
  logic signed [ACC_W-1:0] sum_re[NUM_WINDOWS];
  logic signed [ACC_W-1:0] sum_im[NUM_WINDOWS];
  logic [ENERGY_W-1:0] sum_energy[NUM_WINDOWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s3 <= 1'b0;
    end else begin
      end_valid_s3 <= end_valid_s2;
    end
  end

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_sum
    blx_trk_window_sum #(
        .WIDTH(ACC_W)
    ) u_sum_re (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(window_clear_s2[SUM_RE][w]),
        .term (window_add_s2[SUM_RE][w] ? ACC_W'(pair_re_s2) : '0),
        .total(sum_re[w])
    );

    blx_trk_window_sum #(
        .WIDTH(ACC_W)
    ) u_sum_im (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(window_clear_s2[SUM_IM][w]),
        .term (window_add_s2[SUM_IM][w] ? ACC_W'(pair_im_s2) : '0),
        .total(sum_im[w])
    );

    blx_trk_window_sum #(
        .WIDTH(ENERGY_W)
    ) u_sum_energy (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(window_clear_s2[SUM_ENERGY][w]),
        .term (window_add_s2[SUM_ENERGY][w] ? ENERGY_W'(pair_energy_s2) : '0),
        .total(sum_energy[w])
    );
  end

  always_ff @(posedge clk) begin
    if (end_valid_s2) begin
      link_s3 <= link_s2;
    end
  end

  // Magnitudes of the three windows, one per cycle through the CORDIC
  typedef struct packed {
    logic [LINK_W-1:0] link;
    logic [CORDIC_IN_W-1:0] energy_early;
    logic [CORDIC_IN_W-1:0] energy_prompt;
    logic [CORDIC_IN_W-1:0] energy_late;
  } job_energy_t;

  logic [WINDOW_W-1:0] feed_count;
  logic signed [CORDIC_IN_W-1:0] held_re[NUM_WINDOWS];
  logic signed [CORDIC_IN_W-1:0] held_im[NUM_WINDOWS];
  logic cordic_valid;
  logic signed [CORDIC_IN_W-1:0] cordic_x;
  logic signed [CORDIC_IN_W-1:0] cordic_y;
  // The queue never fills or runs dry, as its checker shows
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic queue_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_pop;
  job_energy_t queue_in;
  job_energy_t queue_out;
  // Occupancy is only seen by the FIFO checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    queue_in.link = link_s3;
    // Half the summed energy, at the scale of the truncated correlation
    queue_in.energy_early = CORDIC_IN_W'(sum_energy[0] >> (TRUNC_SHIFT + 1));
    queue_in.energy_prompt = CORDIC_IN_W'(sum_energy[1] >> (TRUNC_SHIFT + 1));
    queue_in.energy_late = CORDIC_IN_W'(sum_energy[2] >> (TRUNC_SHIFT + 1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_count   <= '0;
      cordic_valid <= 1'b0;
    end else begin
      if (end_valid_s3) begin
        feed_count <= WINDOW_W'(NUM_WINDOWS);
      end else if (feed_count != '0) begin
        feed_count <= feed_count - 1'b1;
      end
      cordic_valid <= feed_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (end_valid_s3) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        held_re[w] <= CORDIC_IN_W'(sum_re[w] >>> TRUNC_SHIFT);
        held_im[w] <= CORDIC_IN_W'(sum_im[w] >>> TRUNC_SHIFT);
      end
    end else if (feed_count != '0) begin
      held_re[0] <= held_re[1];
      held_im[0] <= held_im[1];
      held_re[1] <= held_re[2];
      held_im[1] <= held_im[2];
    end
  end

  always_ff @(posedge clk) begin
    if (feed_count != '0) begin
      cordic_x <= held_re[0];
      cordic_y <= held_im[0];
    end
  end

  blx_sync_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(job_energy_t))
  ) u_energy_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid_s3),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  logic magnitude_valid;
  logic [CORDIC_IN_W:0] magnitude;
  // Only the magnitude is used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_ANGLE_W-1:0] magnitude_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  blx_cordic_vec #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(CORDIC_ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_valid),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .out_valid(magnitude_valid),
      .out_mag  (magnitude),
      .out_angle(magnitude_angle)
  );

  // Penalties in arrival order: early, prompt, late
  logic [WINDOW_W-1:0] magnitude_index;
  logic signed [PENALTY_W-1:0] penalty_early;
  logic signed [PENALTY_W-1:0] penalty_late;
  logic [CORDIC_IN_W-1:0] energy_selected;

  always_comb begin
    case (magnitude_index)
      WINDOW_EARLY: energy_selected = queue_out.energy_early;
      WINDOW_PROMPT: energy_selected = queue_out.energy_prompt;
      default: energy_selected = queue_out.energy_late;
    endcase
  end

  assign queue_pop = magnitude_valid && magnitude_index == WINDOW_LATE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_index <= WINDOW_EARLY;
    end else if (magnitude_valid) begin
      magnitude_index <= (magnitude_index == WINDOW_LATE) ? WINDOW_EARLY : magnitude_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (magnitude_valid && magnitude_index == WINDOW_EARLY) begin
      penalty_early <= $signed(PENALTY_W'(energy_selected)) - $signed(PENALTY_W'(magnitude));
    end
  end

  logic penalty_valid;
  logic [LINK_W-1:0] penalty_link;
  logic [CORDIC_IN_W-1:0] margin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      penalty_valid <= 1'b0;
    end else begin
      penalty_valid <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      penalty_late <= $signed(PENALTY_W'(energy_selected)) - $signed(PENALTY_W'(magnitude));
      penalty_link <= queue_out.link;
      margin <= queue_out.energy_prompt >> MARGIN_SHIFT;
    end
  end

  // Vote with a margin of an eighth of the prompt energy
  logic signed [PENALTY_W:0] penalty_difference;

  assign penalty_difference = (PENALTY_W + 1)'(penalty_early) - (PENALTY_W + 1)'(penalty_late);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_vote_valid <= 1'b0;
    end else begin
      cp_vote_valid <= penalty_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (penalty_valid) begin
      cp_vote_link  <= penalty_link;
      cp_vote_late  <= penalty_difference > $signed((PENALTY_W + 1)'(margin));
      cp_vote_early <= -penalty_difference > $signed((PENALTY_W + 1)'(margin));
    end
  end

endmodule
