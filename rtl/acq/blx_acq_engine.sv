// One sync search engine of the acquisition pool.
// It reads the link's 64-sample sync window from each antenna tile once per CFO hypothesis, applies
// the stream gain and derotates by the carried CFO plus the hypothesis. The metric block
// correlates both halves of the sync body against one reference at the 33 lags and sums them over
// four-lag windows, and the peak block tests the strongest window over all hypotheses and measures
// its residual CFO.
module blx_acq_engine
  import blx_pkg::*;
  import blx_sync_table_pkg::*;
  import blx_track_table_pkg::*;
  import blx_hopset_pkg::FLOOR_LEVEL_W;
  import blx_hopset_pkg::FLOOR_SHIFT;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             pool_engine_start,
    input  blx_search_t                                      pool_engine_search,
    input  logic               [FLOOR_LEVEL_W-1:0]           pool_engine_floor_level,
    input  logic               [  NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    output logic                                             engine_pool_idle,
    output logic               [ MAX_ANTENNAS-1:0]           engine_buf_rd_valid,
    output blx_tile_req_t      [ MAX_ANTENNAS-1:0]           engine_buf_rd_req,
    // Antenna B's data is unused in the single build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [ MAX_ANTENNAS-1:0][IQ_W-1:0] buf_engine_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             engine_pool_result_valid,
    input  logic                                             pool_engine_result_ready,
    output blx_search_result_t                               engine_pool_result
);

  // The correlation leaves out the last three samples of each half, so that the second half of
  // a path up to three samples late stays clear of the prefix of data symbol 0.
  localparam int CORR_LEN = SYNC_CORR_LEN;

  // Largest correlation magnitude, from a full-scale sample against every tap
  function automatic int corr_bound();
    int taps;
    taps = 0;
    for (int n = 0; n < CORR_LEN; n++) begin
      taps += (SYNC_REF_RE[n] < 0) ? -SYNC_REF_RE[n] : SYNC_REF_RE[n];
      taps += (SYNC_REF_IM[n] < 0) ? -SYNC_REF_IM[n] : SYNC_REF_IM[n];
    end
    return taps << (SAMPLE_W - 1);
  endfunction

  localparam int POWER_W = 24;
  localparam int CORR_SHIFT = 4;
  // The margin of one truncation step keeps -2^(TRUNC_W - 1) out of the truncated correlation,
  // which lets each square drop its top bit.
  localparam int ACC_W = $clog2(corr_bound() + (1 << CORR_SHIFT)) + 1;
  localparam int TRUNC_W = ACC_W - CORR_SHIFT;
  localparam int SQUARE_W = 2 * TRUNC_W - 2;
  localparam int METRIC_FULL_W = SQUARE_W + 3;
  localparam int CROSS_W = 2 * TRUNC_W + 1;
  localparam int WINDOW_W = METRIC_FULL_W + 2;
  localparam int ENERGY_W = POWER_W + 7;
  localparam int THRESHOLD_W = 8;
  localparam int METRIC_SHIFT = 19;
  localparam int ANGLE_W = 16;
  localparam int RESIDUAL_PRODUCT_W = ANGLE_W + SYNC_CFO_SCALE_W;
  // Rounding half step less the reference's own angle
  localparam logic signed [RESIDUAL_PRODUCT_W-1:0] RESIDUAL_OFFSET =
      (1 <<< (SYNC_CFO_SCALE_SHIFT - 1)) - SYNC_ANGLE_BIAS * SYNC_CFO_SCALE;
  localparam int SCALE_PRODUCT_W = CFO_W + FREQ_SCALE_W + 1;
  localparam int SCALE_SHIFT = 20;
  // The scale product is taken in six partial products, the CFO in two halves and the scale in
  // three parts, because one of half width still took most of a cycle
  localparam int CFO_LOW_W = CFO_W / 2;
  localparam int CFO_PARTS = 2;
  localparam int SCALE_PARTS = 3;
  localparam int SCALE_PART_W = FREQ_SCALE_W / SCALE_PARTS;
  localparam int SCALE_PARTIAL_W = CFO_LOW_W + SCALE_PART_W + 1;
  localparam int SCALE_SUM_W = SCALE_PRODUCT_W + 1;
  localparam int HYP_STEP_SHIFT = PHASE_W - 5;
  localparam int WARM_PASSES = 1;
  localparam int COLD_PASSES = 3;
  localparam int PASS_W = 2;
  localparam int INDEX_W = 6;
  localparam int LAST_INDEX = SYNC_WIN_LEN - 1;
  localparam int READ_LATENCY = 2;
  localparam int COLD_HYPOTHESES = 5;
  localparam int MAX_HYPOTHESIS = 2;
  localparam int ENTRY_W = $clog2(COLD_HYPOTHESES);
  localparam int WATCH_LAG = 2;
  localparam int WATCH_LIMIT = TILE_DEPTH - WATCH_LAG;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCALE,
    ST_ROUND,
    ST_READ,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // Cold hypotheses in the order 0, -1, +1, -2, +2, and round r starts at entry 3r mod 5
  function automatic logic signed [HYP_W-1:0] cold_hypothesis(input logic [HYP_W-1:0] round,
                                                              input logic [PASS_W-1:0] pass);
    logic [ENTRY_W-1:0] start;
    logic [ENTRY_W-1:0] entry;
    case (round)
      HYP_W'(1): start = ENTRY_W'(3);
      HYP_W'(2): start = ENTRY_W'(1);
      default:   start = '0;
    endcase
    entry = start + ENTRY_W'(pass);
    if (entry >= ENTRY_W'(COLD_HYPOTHESES)) begin
      entry = entry - ENTRY_W'(COLD_HYPOTHESES);
    end
    case (entry)
      ENTRY_W'(1): return -HYP_W'(1);
      ENTRY_W'(2): return HYP_W'(1);
      ENTRY_W'(3): return -HYP_W'(MAX_HYPOTHESIS);
      ENTRY_W'(4): return HYP_W'(MAX_HYPOTHESIS);
      default:     return '0;
    endcase
  endfunction

  state_e state;
  blx_search_t search_q;
  logic [FLOOR_LEVEL_W-1:0] floor_level_q;
  logic [PASS_W-1:0] read_pass;
  logic [INDEX_W-1:0] read_index;
  logic [PASS_W-1:0] last_pass;
  logic [FREQ_SCALE_W-1:0] scale_q;
  logic signed [SCALE_PARTIAL_W-1:0] scale_partial_q[CFO_PARTS][SCALE_PARTS];
  logic signed [PHASE_W-1:0] inc_base_q;
  logic final_done;

  assign last_pass = search_q.cold ? PASS_W'(COLD_PASSES - 1) : PASS_W'(WARM_PASSES - 1);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      read_pass <= '0;
      read_index <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (pool_engine_start) begin
            state <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          state <= ST_ROUND;
        end
        ST_ROUND: begin
          state <= ST_READ;
          read_pass <= '0;
          read_index <= '0;
        end
        ST_READ: begin
          read_index <= read_index + 1'b1;
          if (read_index == INDEX_W'(LAST_INDEX)) begin
            read_pass <= read_pass + 1'b1;
            if (read_pass == last_pass) begin
              state <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (final_done) begin
            state <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (pool_engine_result_ready) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign engine_pool_idle = state == ST_IDLE;

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && pool_engine_start) begin
      search_q      <= pool_engine_search;
      floor_level_q <= pool_engine_floor_level;
      scale_q       <= FREQ_SCALE_W'(FREQ_SCALE[pool_engine_search.freq]);
    end
  end

  // Carried CFO scaled to the hop frequency. The sum's bits below SCALE_SHIFT only carry into the
  // increment.
  logic signed [CFO_LOW_W:0] cfo_part[CFO_PARTS];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCALE_SUM_W-1:0] scale_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfo_part[0] = {1'b0, search_q.cfo_norm[CFO_LOW_W-1:0]};
  assign cfo_part[1] = (CFO_LOW_W + 1)'($signed(search_q.cfo_norm[CFO_W-1:CFO_LOW_W]));

  // Each partial product is the sum of the CFO half shifted by every set bit of the scale part,
  // so that no recoding of the scale sits ahead of the adders
  function automatic logic signed [SCALE_PARTIAL_W-1:0] scale_product(
      input logic signed [CFO_LOW_W:0] cfo, input logic [SCALE_PART_W-1:0] part);
    logic signed [SCALE_PARTIAL_W-1:0] sum;
    sum = '0;
    for (int bit_index = 0; bit_index < SCALE_PART_W; bit_index++) begin
      sum += part[bit_index] ? SCALE_PARTIAL_W'(cfo) <<< bit_index : '0;
    end
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    if (state == ST_SCALE) begin
      for (int half = 0; half < CFO_PARTS; half++) begin
        for (int part = 0; part < SCALE_PARTS; part++) begin
          scale_partial_q[half][part] <=
              scale_product(cfo_part[half], scale_q[SCALE_PART_W*part+:SCALE_PART_W]);
        end
      end
    end
  end

  assign scale_sum = SCALE_SUM_W'(scale_partial_q[0][0]) +
      (SCALE_SUM_W'(scale_partial_q[0][1]) <<< SCALE_PART_W) +
      (SCALE_SUM_W'(scale_partial_q[0][2]) <<< (2 * SCALE_PART_W)) +
      (SCALE_SUM_W'(scale_partial_q[1][0]) <<< CFO_LOW_W) +
      (SCALE_SUM_W'(scale_partial_q[1][1]) <<< (CFO_LOW_W + SCALE_PART_W)) +
      (SCALE_SUM_W'(scale_partial_q[1][2]) <<< (CFO_LOW_W + 2 * SCALE_PART_W)) +
      (SCALE_SUM_W'(1) << (SCALE_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (state == ST_ROUND) begin
      if (search_q.cold) begin
        inc_base_q <= '0;
      end else begin
        inc_base_q <= scale_sum[SCALE_SHIFT+:PHASE_W];
      end
    end
  end

  // Window watch
  // The ingest goes on writing the link's tiles while we read them. Above the rated input it can
  // reach the window before the last pass is done, so we compare the link's counts with the
  // window's first count in every cycle. The counts are two cycles old when the result gates a
  // read, and a stream gains at most one sample per cycle, so the limit keeps WATCH_LAG samples
  // in hand. Once the window is lost the engine stops reading and the search is a miss.
  logic [STREAM_W-1:0] stream_a;
  logic [NUM_ANTENNAS-1:0][COUNT_W-1:0] watch_count_q;
  logic watch_ok;
  logic window_lost_q;
  logic reading_next;

  assign stream_a = (NUM_ANTENNAS == 2) ? STREAM_W'({search_q.link, 1'b0}) : STREAM_W'(search_q.link);

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      watch_count_q[a] <= ingest_count[stream_a | STREAM_W'(a)];
    end
  end

  always_comb begin
    logic [COUNT_W-1:0] difference;
    watch_ok = 1'b1;
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      difference = ((a == 0) ? search_q.win_start_a : search_q.win_start_b)
          + COUNT_W'(WATCH_LIMIT) - watch_count_q[a];
      watch_ok &= !difference[COUNT_W-1];
    end
  end

  // Only a loss before the last read counts
  assign reading_next = (state == ST_ROUND) || ((state == ST_READ)
      && !((read_index == INDEX_W'(LAST_INDEX)) && (read_pass == last_pass)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_lost_q <= 1'b0;
    end else if (state == ST_IDLE) begin
      window_lost_q <= 1'b0;
    end else if (reading_next && !watch_ok) begin
      window_lost_q <= 1'b1;
    end
  end

  // Tile reads
  logic reading;
  logic read_enable;
  logic signed [HYP_W-1:0] read_hypothesis;
  logic [PHASE_W-1:0] read_inc;
  logic [TILE_ADDR_W-1:0] read_addr;

  assign reading = state == ST_READ;
  assign read_enable = reading && !window_lost_q;
  assign read_hypothesis = search_q.cold ? cold_hypothesis(search_q.cold_round, read_pass) : '0;
  assign read_inc = inc_base_q + (PHASE_W'(read_hypothesis) <<< HYP_STEP_SHIFT);
  assign read_addr = search_q.win_start_a[TILE_ADDR_W-1:0] + TILE_ADDR_W'(read_index);

  always_comb begin
    engine_buf_rd_valid = '0;
    engine_buf_rd_req = '0;
    engine_buf_rd_valid[0] = read_enable;
    engine_buf_rd_req[0].stream = stream_a;
    engine_buf_rd_req[0].addr = read_addr;
    if (NUM_ANTENNAS == 2) begin
      engine_buf_rd_valid[1] = read_enable;
      engine_buf_rd_req[1].stream = stream_a | STREAM_W'(1);
      engine_buf_rd_req[1].addr = search_q.win_start_b[TILE_ADDR_W-1:0] + TILE_ADDR_W'(read_index);
    end
  end

  // Read data returns READ_LATENCY cycles after the request
  logic [READ_LATENCY-1:0] return_valid;
  logic [READ_LATENCY-1:0] return_blank;
  logic [READ_LATENCY-1:0] return_first;
  logic [PHASE_W-1:0] return_inc[READ_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      return_valid <= {return_valid[READ_LATENCY-2:0], reading};
    end
  end

  always_ff @(posedge clk) begin
    return_first  <= {return_first[READ_LATENCY-2:0], read_index == '0};
    return_blank  <= {return_blank[READ_LATENCY-2:0], window_lost_q};
    return_inc[0] <= read_inc;
    for (int step = 1; step < READ_LATENCY; step++) begin
      return_inc[step] <= return_inc[step-1];
    end
  end

  // Derotator inputs from flops
  logic derotate_valid;
  logic [PHASE_W-1:0] derotate_phase;
  logic [NUM_ANTENNAS-1:0][IQ_W-1:0] derotate_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derotate_valid <= 1'b0;
    end else begin
      derotate_valid <= return_valid[READ_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (return_valid[READ_LATENCY-1]) begin
      derotate_sample <= return_blank[READ_LATENCY-1] ? '0 : buf_engine_rd_data[NUM_ANTENNAS-1:0];
      derotate_phase <= return_first[READ_LATENCY-1] ? '0 :
          derotate_phase + return_inc[READ_LATENCY-1];
    end
  end

  // Gain and derotation per antenna
  logic [NUM_ANTENNAS-1:0] rotated_valid;
  logic [NUM_ANTENNAS-1:0][IQ_W-1:0] rotated_sample;

  for (genvar a = 0; a < NUM_ANTENNAS; a++) begin : g_antenna
    blx_gain_derotate u_derotate (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (derotate_valid),
        .in_sample (derotate_sample[a]),
        .in_gain   ((a == 0) ? search_q.gain_a : search_q.gain_b),
        .in_phase  (derotate_phase),
        .out_valid (rotated_valid[a]),
        .out_sample(rotated_sample[a])
    );
  end

  // Correlation and window metric
  logic [ENERGY_W-1:0] energy;
  logic window_valid;
  logic window_first;
  logic window_last;
  logic [INDEX_W-1:0] window_timing;
  logic [PASS_W-1:0] window_pass;
  logic [WINDOW_W-1:0] window_sum;
  logic [WINDOW_W-1:0] window_metric;
  logic [ACQ_WINDOW_LAGS-1:0][METRIC_FULL_W-1:0] window_lag_metric;
  logic signed [WINDOW_W-1:0] window_cross_re;
  logic signed [WINDOW_W-1:0] window_cross_im;

  blx_acq_metric #(
      .NUM_ANTENNAS (NUM_ANTENNAS),
      .PASS_W       (PASS_W),
      .INDEX_W      (INDEX_W),
      .CORR_LEN     (CORR_LEN),
      .ACC_W        (ACC_W),
      .POWER_W      (POWER_W),
      .CORR_SHIFT   (CORR_SHIFT),
      .METRIC_FULL_W(METRIC_FULL_W),
      .CROSS_W      (CROSS_W),
      .WINDOW_W     (WINDOW_W),
      .ENERGY_W     (ENERGY_W)
  ) u_metric (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_clear      (state == ST_IDLE),
      .in_last_pass  (last_pass),
      .in_valid      (rotated_valid),
      .in_sample     (rotated_sample),
      .out_energy    (energy),
      .out_valid     (window_valid),
      .out_first     (window_first),
      .out_last      (window_last),
      .out_timing    (window_timing),
      .out_pass      (window_pass),
      .out_window    (window_sum),
      .out_metric    (window_metric),
      .out_lag_metric(window_lag_metric),
      .out_cross_re  (window_cross_re),
      .out_cross_im  (window_cross_im)
  );

  // Peak, threshold and residual CFO
  logic scale_hit;
  logic [INDEX_W-1:0] best_index;
  logic [PASS_W-1:0] best_pass;
  logic [WINDOW_W-1:0] best_metric;
  logic signed [RESIDUAL_PRODUCT_W-1:0] residual_product;

  blx_acq_peak #(
      .PASS_W     (PASS_W),
      .INDEX_W    (INDEX_W),
      .WINDOW_W   (WINDOW_W),
      .LAG_W      (METRIC_FULL_W),
      .ENERGY_W   (ENERGY_W),
      .THRESHOLD_W(THRESHOLD_W),
      .ANGLE_W    (ANGLE_W)
  ) u_peak (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_energy           (energy),
      .in_threshold        (search_q.threshold),
      .in_cold             (search_q.cold),
      .in_intact           (search_q.intact && !window_lost_q),
      .in_valid            (window_valid),
      .in_first            (window_first),
      .in_last             (window_last),
      .in_timing           (window_timing),
      .in_pass             (window_pass),
      .in_window           (window_sum),
      .in_metric           (window_metric),
      .in_lag_metric       (window_lag_metric),
      .in_cross_re         (window_cross_re),
      .in_cross_im         (window_cross_im),
      .out_valid           (final_done),
      .out_hit             (scale_hit),
      .out_index           (best_index),
      .out_pass            (best_pass),
      .out_metric          (best_metric),
      .out_residual_product(residual_product)
  );

  // Result
  logic signed [HYP_W-1:0] best_hypothesis;

  assign best_hypothesis = search_q.cold ? cold_hypothesis(search_q.cold_round, best_pass) : '0;

  always_ff @(posedge clk) begin
    if (final_done) begin
      engine_pool_result.link <= search_q.link;
      engine_pool_result.epoch <= search_q.epoch;
      engine_pool_result.hop <= search_q.hop;
      engine_pool_result.freq <= search_q.freq;
      engine_pool_result.cold <= search_q.cold;
      engine_pool_result.hit <= scale_hit;
      engine_pool_result.offset <= scale_hit ? OFFSET_W'(best_index) - OFFSET_W'(MAX_OFFSET) : '0;
      engine_pool_result.int_cfo <= scale_hit ? best_hypothesis : '0;
      engine_pool_result.residual_inc <= scale_hit ?
          PHASE_W'((residual_product + RESIDUAL_OFFSET) >>> SYNC_CFO_SCALE_SHIFT) : '0;
      engine_pool_result.metric <= METRIC_W'(best_metric >> METRIC_SHIFT);
      engine_pool_result.quiet <= (energy >> FLOOR_SHIFT) < ENERGY_W'(floor_level_q);
    end
  end

  assign engine_pool_result_valid = state == ST_DONE;

endmodule
