// FFT feed: window read, gain and derotation, and the cyclic-prefix lane for tracking.
// The main lane reads a job's 32 window samples per antenna on consecutive cycles from tile
// client 0 and passes them through the gain and derotation block into the core. When a pass
// ends, the second lane reads that pass's 20 raw CP and tail samples from client 1 while the main
// lane moves on to another stream, so the two lanes never meet on a tile.
module blx_fft_feed
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int GRANT_LATENCY_MAX = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         init_busy,
    input  logic                                         trk_fft_job_valid,
    // The descriptor goes whole to the output stage, and the feed reads only its window, gain and
    // NCO fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_fft_job_t                                 trk_fft_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         fft_sched_ready,
    output logic          [            1:0]              fft_buf_rd_valid,
    output blx_tile_req_t [            1:0]              fft_buf_rd_req,
    input  logic          [            1:0][   IQ_W-1:0] buf_fft_rd_data,
    input  logic          [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    output logic                                         feed_core_valid,
    output logic          [  BIN_IDX_W-1:0]              feed_core_index,
    output logic                                         feed_core_antenna,
    output logic signed   [   SAMPLE_W-1:0]              feed_core_re,
    output logic signed   [   SAMPLE_W-1:0]              feed_core_im,
    output logic                                         fft_trk_cp_valid,
    output blx_cp_beat_t                                 fft_trk_cp,
    output logic                                         feed_lost_valid,
    output logic                                         feed_lost
);

  localparam int DEROTATE_LATENCY = 6;
  localparam int READ_LATENCY = 2;
  localparam int PASS_LEN = FFT_LEN;
  localparam int JOB_LEN = PASS_LEN * NUM_ANTENNAS;
  localparam int REMAIN_W = $clog2(JOB_LEN + 1);
  localparam int CP_SAMPLES = 20;
  localparam int CP_HEAD = 10;
  localparam int CP_INDEX_W = 5;
  localparam logic [TILE_ADDR_W-1:0] CP_HEAD_OFFSET = TILE_ADDR_W'(CP_HEAD - FFT_BACKOFF);
  localparam logic [TILE_ADDR_W-1:0] CP_TAIL_GAP = TILE_ADDR_W'(FFT_LEN - CP_HEAD);
  // The oldest word a job reads is its first CP sample, CP_HEAD - FFT_BACKOFF before win_start.
  // A read issued on a count one cycle old finds that word intact while the count is at most
  // WATCH_LIMIT past win_start.
  localparam int WATCH_LIMIT = TILE_DEPTH - 1 - (CP_HEAD - FFT_BACKOFF);
  localparam logic [COUNT_W-1:0] WATCH_TERM = COUNT_W'(WATCH_LIMIT + 1);
  localparam int GROUP_W = 4;
  localparam int GROUPS = COUNT_W / GROUP_W;

  function automatic logic [STREAM_W-1:0] stream_of(input logic [LINK_W-1:0] link,
                                                    input logic antenna);
    if (NUM_ANTENNAS == 2) begin
      return {link[LINK_W-2:0], antenna};
    end
    return link;
  endfunction

  // What the lanes keep of a job
  typedef struct packed {
    logic [LINK_W-1:0]      link;
    logic [EPOCH_W-1:0]     epoch;
    logic [HOP_W-1:0]       hop;
    logic [GAIN_W-1:0]      gain_a;
    logic [GAIN_W-1:0]      gain_b;
    logic [TILE_ADDR_W-1:0] base_a;
    logic [TILE_ADDR_W-1:0] base_b;
    logic [TILE_ADDR_W-1:0] cp_base_a;
    logic [TILE_ADDR_W-1:0] cp_base_b;
    logic [PHASE_W-1:0]     nco_phase;
    logic [PHASE_W-1:0]     nco_inc;
    logic [COUNT_W-1:0]     window_a;
    logic [COUNT_W-1:0]     window_b;
  } lane_job_t;

  // The shift step is left to the estimator
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_job_t lane_job_of(input blx_fft_job_t fft_job);
    lane_job_t result;
    logic [TILE_ADDR_W-1:0] shift;
    shift = TILE_ADDR_W'($signed(fft_job.shift));
    result.link = fft_job.job.link;
    result.epoch = fft_job.job.epoch;
    result.hop = fft_job.job.hop;
    result.gain_a = fft_job.job.cfg.gain_a;
    result.gain_b = fft_job.job.cfg.gain_b;
    result.base_a = fft_job.job.win_start_a[TILE_ADDR_W-1:0] + shift;
    result.base_b = fft_job.job.win_start_b[TILE_ADDR_W-1:0] + shift;
    result.cp_base_a = fft_job.job.win_start_a[TILE_ADDR_W-1:0] - CP_HEAD_OFFSET;
    result.cp_base_b = fft_job.job.win_start_b[TILE_ADDR_W-1:0] - CP_HEAD_OFFSET;
    result.nco_phase = fft_job.nco_phase;
    result.nco_inc = fft_job.nco_inc;
    result.window_a = fft_job.job.win_start_a;
    result.window_b = fft_job.job.win_start_b;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Window watch
  // Above the rated input the ingest can reach a job's window while the lanes still read it. Each
  // read is checked against the stream's count when it is issued, and once a job's window is lost
  // its remaining reads are not issued and pass zeros on.
  // A read is intact while window + WATCH_LIMIT - count is not negative. The count arrives late
  // behind its 32-to-1 select, and a borrow chain after it missed the clock, so we add window,
  // ~count and WATCH_LIMIT + 1 in carry-save form and find the carry into the sign bit with a tree
  // over 4-bit groups. The result is exactly that of the plain sum.
  function automatic logic low_less(input logic [COUNT_W-2:0] left,
                                    input logic [COUNT_W-2:0] right);
    logic [COUNT_W-1:0] left_low;
    logic [COUNT_W-1:0] right_low;
    logic [GROUPS-1:0] less;
    logic [GROUPS-1:0] equal;
    left_low = {1'b0, left};
    right_low = {1'b0, right};
    for (int group = 0; group < GROUPS; group++) begin
      less[group] = left_low[GROUP_W*group+:GROUP_W] < right_low[GROUP_W*group+:GROUP_W];
      equal[group] = left_low[GROUP_W*group+:GROUP_W] == right_low[GROUP_W*group+:GROUP_W];
    end
    for (int level = 1; level < GROUPS; level *= 2) begin
      for (int group = 0; group < GROUPS / (2 * level); group++) begin
        less[group] = less[2*group+1] || (equal[2*group+1] && less[2*group]);
        equal[group] = equal[2*group+1] && equal[2*group];
      end
    end
    return less[0];
  endfunction

  function automatic logic window_intact(input logic [COUNT_W-1:0] count,
                                         input logic [COUNT_W-1:0] window);
    logic [COUNT_W-1:0] inverse;
    logic [COUNT_W-1:0] sum;
    logic [COUNT_W-1:0] carry;
    inverse = ~count;
    sum = window ^ inverse ^ WATCH_TERM;
    carry = {(window[COUNT_W-2:0] & inverse[COUNT_W-2:0])
        | (window[COUNT_W-2:0] & WATCH_TERM[COUNT_W-2:0])
        | (inverse[COUNT_W-2:0] & WATCH_TERM[COUNT_W-2:0]), 1'b0};

    // sum + carry carries into its sign bit when sum[30:0] > ~carry[30:0]
    return !(sum[COUNT_W-1] ^ carry[COUNT_W-1]
        ^ low_less(~carry[COUNT_W-2:0], sum[COUNT_W-2:0]));
  endfunction

  // The check reads only the link and the windows
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_intact(input lane_job_t job,
                                      input logic [NUM_STREAMS-1:0][COUNT_W-1:0] counts);
    logic intact;
    intact = window_intact(counts[stream_of(job.link, 1'b0)], job.window_a);
    if (NUM_ANTENNAS == 2) begin
      intact &= window_intact(counts[stream_of(job.link, 1'b1)], job.window_b);
    end
    return intact;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Main lane state
  logic lane_active;
  logic [BIN_IDX_W-1:0] lane_index;
  logic lane_antenna;
  lane_job_t lane_job;
  logic [PHASE_W-1:0] lane_phase;
  logic lane_pass_end;
  logic lane_job_end;
  logic [REMAIN_W-1:0] lane_remaining;

  logic pending_valid;
  lane_job_t pending_job;

  assign lane_pass_end = lane_active && (lane_index == BIN_IDX_W'(PASS_LEN - 1));
  assign lane_job_end  = lane_pass_end && (NUM_ANTENNAS == 1 || lane_antenna);

  always_comb begin
    lane_remaining = '0;
    if (lane_active) begin
      lane_remaining = REMAIN_W'(PASS_LEN) - REMAIN_W'(lane_index);
      if (NUM_ANTENNAS == 2 && !lane_antenna) begin
        lane_remaining = lane_remaining + REMAIN_W'(PASS_LEN);
      end
    end
  end

  // Offers to the scheduler
  // The offer rises when a job granted now, arriving 1 to GRANT_LATENCY_MAX cycles later, would
  // still find the running job reading, so back-to-back jobs read without a gap. It stays up
  // until a job lands. The scheduler grants once per offer and then waits for it to drop.
  logic job_to_lane;
  logic pending_to_lane;
  logic lane_load;
  lane_job_t load_job;

  assign fft_sched_ready = !init_busy && !pending_valid
      && (lane_remaining <= REMAIN_W'(GRANT_LATENCY_MAX));

  // Job placement
  assign job_to_lane = trk_fft_job_valid && !pending_valid && !lane_active;
  assign pending_to_lane = pending_valid && !lane_active;
  assign lane_load = job_to_lane || pending_to_lane;
  assign load_job = pending_valid ? pending_job : lane_job_of(trk_fft_job);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (pending_to_lane) begin
      pending_valid <= 1'b0;
    end else if (trk_fft_job_valid && !job_to_lane) begin
      pending_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_fft_job_valid && !job_to_lane) begin
      pending_job <= lane_job_of(trk_fft_job);
    end
  end

  // Main lane
  // A job's first read is requested in the cycle it is placed, so the lane starts at sample 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_active  <= 1'b0;
      lane_index   <= '0;
      lane_antenna <= 1'b0;
    end else if (lane_load) begin
      lane_active  <= 1'b1;
      lane_index   <= BIN_IDX_W'(1);
      lane_antenna <= 1'b0;
    end else if (lane_active) begin
      lane_index <= lane_index + BIN_IDX_W'(1);
      if (lane_job_end) begin
        lane_active <= 1'b0;
      end else if (lane_pass_end) begin
        lane_antenna <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_load) begin
      lane_job   <= load_job;
      lane_phase <= load_job.nco_phase + load_job.nco_inc;
    end else if (lane_active) begin
      lane_phase <= lane_pass_end ? lane_job.nco_phase : lane_phase + lane_job.nco_inc;
    end
  end

  // Main lane request and its side pipeline
  typedef struct packed {
    logic                 valid;
    logic [BIN_IDX_W-1:0] index;
    logic                 antenna;
    logic [GAIN_W-1:0]    gain;
    logic [PHASE_W-1:0]   phase;
  } main_side_t;

  main_side_t main_side_q[READ_LATENCY+1];
  main_side_t main_side;
  lane_job_t stored_job;
  logic port_intact;
  logic stored_intact;
  logic main_intact;
  logic main_lost_q;
  logic main_read;
  logic [READ_LATENCY:0] main_blank_q;

  // Read check of the main lane
  // A job straight from the port and a stored job are checked side by side, and the port's valid
  // only picks between them, to keep it off the count select. The stored job's select is a
  // register copy of pending_to_lane, formed a cycle ahead from the next values of the lane and
  // the pending slot, one copy for the link and one for each window, so that it reaches the
  // count select through no gate and a small load.
  localparam int SELECT_COPIES = 3;

  logic pending_next;
  logic lane_active_next;
  (* keep *) logic [SELECT_COPIES-1:0] pending_to_lane_q;

  assign pending_next = !pending_to_lane && (pending_valid || (trk_fft_job_valid && !job_to_lane));
  assign lane_active_next = lane_load || (lane_active && !lane_job_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_to_lane_q <= '0;
    end else begin
      pending_to_lane_q <= {SELECT_COPIES{pending_next && !lane_active_next}};
    end
  end

  always_comb begin
    stored_job = lane_job;
    stored_job.link = pending_to_lane_q[0] ? pending_job.link : lane_job.link;
    stored_job.window_a = pending_to_lane_q[1] ? pending_job.window_a : lane_job.window_a;
    stored_job.window_b = pending_to_lane_q[2] ? pending_job.window_b : lane_job.window_b;
  end

  assign port_intact = job_intact(lane_job_of(trk_fft_job), ingest_count);
  assign stored_intact = job_intact(stored_job, ingest_count);
  assign main_intact = job_to_lane ? port_intact : stored_intact;

  assign main_read = (lane_load || lane_active) && main_intact && !(lane_active && main_lost_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_lost_q <= 1'b0;
    end else if (lane_load) begin
      main_lost_q <= !main_intact;
    end else if (lane_active) begin
      main_lost_q <= main_lost_q || !main_intact;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_blank_q <= '0;
    end else begin
      main_blank_q <= {main_blank_q[READ_LATENCY-1:0], (lane_load || lane_active) && !main_read};
    end
  end

  always_comb begin
    if (lane_load) begin
      main_side.valid = 1'b1;
      main_side.index = '0;
      main_side.antenna = 1'b0;
      main_side.gain = load_job.gain_a;
      main_side.phase = load_job.nco_phase;
    end else begin
      main_side.valid = lane_active;
      main_side.index = lane_index;
      main_side.antenna = lane_antenna;
      main_side.gain = lane_antenna ? lane_job.gain_b : lane_job.gain_a;
      main_side.phase = lane_phase;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int step = 0; step <= READ_LATENCY; step++) begin
        main_side_q[step] <= '0;
      end
    end else begin
      main_side_q[0] <= main_side;
      for (int step = 1; step <= READ_LATENCY; step++) begin
        main_side_q[step] <= main_side_q[step-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_buf_rd_valid[0] <= 1'b0;
    end else begin
      fft_buf_rd_valid[0] <= main_read;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_load) begin
      fft_buf_rd_req[0].stream <= stream_of(load_job.link, 1'b0);
      fft_buf_rd_req[0].addr   <= load_job.base_a;
    end else if (lane_active) begin
      fft_buf_rd_req[0].stream <= stream_of(lane_job.link, lane_antenna);
      fft_buf_rd_req[0].addr <= (lane_antenna ? lane_job.base_b : lane_job.base_a)
          + TILE_ADDR_W'(lane_index);
    end
  end

  // Gain and derotation
  logic rotated_valid;
  logic [IQ_W-1:0] rotated_sample;

  blx_gain_derotate u_derotate (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (main_side_q[READ_LATENCY].valid),
      .in_sample (main_blank_q[READ_LATENCY] ? '0 : buf_fft_rd_data[0]),
      .in_gain   (main_side_q[READ_LATENCY].gain),
      .in_phase  (main_side_q[READ_LATENCY].phase),
      .out_valid (rotated_valid),
      .out_sample(rotated_sample)
  );

  logic [DEROTATE_LATENCY-1:0][BIN_IDX_W-1:0] rotated_index_q;
  logic [DEROTATE_LATENCY-1:0] rotated_antenna_q;

  always_ff @(posedge clk) begin
    rotated_index_q <= {rotated_index_q[DEROTATE_LATENCY-2:0], main_side_q[READ_LATENCY].index};
    rotated_antenna_q <= {
      rotated_antenna_q[DEROTATE_LATENCY-2:0], main_side_q[READ_LATENCY].antenna
    };
  end

  assign feed_core_valid = rotated_valid;
  assign feed_core_index = rotated_index_q[DEROTATE_LATENCY-1];
  assign feed_core_antenna = rotated_antenna_q[DEROTATE_LATENCY-1];
  assign feed_core_re = rotated_sample[SAMPLE_W-1:0];
  assign feed_core_im = rotated_sample[IQ_W-1:SAMPLE_W];

  // CP lane, one pass behind the main lane
  logic cp_active;
  logic [CP_INDEX_W-1:0] cp_index;
  logic cp_antenna;
  logic cp_final;
  logic [LINK_W-1:0] cp_link;
  logic [EPOCH_W-1:0] cp_epoch;
  logic [HOP_W-1:0] cp_hop;
  logic [TILE_ADDR_W-1:0] cp_base;
  logic [COUNT_W-1:0] cp_window;
  logic cp_lane_end;
  logic cp_intact;
  logic cp_lost_q;
  logic cp_read;

  assign cp_lane_end = cp_active && (cp_index == CP_INDEX_W'(CP_SAMPLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_active <= 1'b0;
      cp_index  <= '0;
    end else if (lane_pass_end) begin
      cp_active <= 1'b1;
      cp_index  <= '0;
    end else if (cp_active) begin
      cp_index <= cp_index + CP_INDEX_W'(1);
      if (cp_lane_end) begin
        cp_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_pass_end) begin
      cp_antenna <= lane_antenna;
      cp_final <= lane_job_end;
      cp_link <= lane_job.link;
      cp_epoch <= lane_job.epoch;
      cp_hop <= lane_job.hop;
      cp_base <= lane_antenna ? lane_job.cp_base_b : lane_job.cp_base_a;
      cp_window <= lane_antenna ? lane_job.window_b : lane_job.window_a;
    end
  end

  // The pass's loss carries over from the main lane, and in the diversity build antenna B's pass
  // also takes over what antenna A's CP reads found, since both belong to one job
  logic cp_lost_now;

  assign cp_intact = window_intact(ingest_count[stream_of(cp_link, cp_antenna)], cp_window);
  assign cp_read = cp_active && cp_intact && !cp_lost_q;
  assign cp_lost_now = cp_lost_q || (cp_active && !cp_intact);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_lost_q <= 1'b0;
    end else if (lane_pass_end) begin
      // The main lane is reading at a pass end, so its check is the stored job's
      cp_lost_q <= main_lost_q || !stored_intact || (cp_lost_q && !cp_final);
    end else if (cp_active) begin
      cp_lost_q <= cp_lost_now;
    end
  end

  // Job loss, once the last read of the job's final pass is checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_lost_valid <= 1'b0;
      feed_lost <= 1'b0;
    end else begin
      feed_lost_valid <= cp_lane_end && cp_final;
      feed_lost <= cp_lost_now;
    end
  end

  typedef struct packed {
    logic                  valid;
    logic                  blank;
    logic                  lost;
    logic [CP_INDEX_W-1:0] index;
    logic                  last;
  } cp_side_t;

  cp_side_t cp_side_q[READ_LATENCY+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int step = 0; step <= READ_LATENCY; step++) begin
        cp_side_q[step] <= '0;
      end
    end else begin
      cp_side_q[0].valid <= cp_active;
      cp_side_q[0].blank <= cp_active && !cp_read;
      cp_side_q[0].lost  <= cp_active && cp_lost_now;
      cp_side_q[0].index <= cp_index;
      cp_side_q[0].last  <= cp_lane_end && cp_final;
      for (int step = 1; step <= READ_LATENCY; step++) begin
        cp_side_q[step] <= cp_side_q[step-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_buf_rd_valid[1] <= 1'b0;
    end else begin
      fft_buf_rd_valid[1] <= cp_read;
    end
  end

  always_ff @(posedge clk) begin
    if (cp_active) begin
      fft_buf_rd_req[1].stream <= stream_of(cp_link, cp_antenna);
      fft_buf_rd_req[1].addr <= cp_base + TILE_ADDR_W'(cp_index)
          + ((cp_index >= CP_INDEX_W'(CP_HEAD)) ? CP_TAIL_GAP : '0);
    end
  end

  // CP beats to tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_trk_cp_valid <= 1'b0;
    end else begin
      fft_trk_cp_valid <= cp_side_q[READ_LATENCY].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cp_side_q[READ_LATENCY].valid) begin
      fft_trk_cp.link <= cp_link;
      fft_trk_cp.epoch <= cp_epoch;
      fft_trk_cp.hop <= cp_hop;
      fft_trk_cp.antenna <= cp_antenna;
      fft_trk_cp.index <= cp_side_q[READ_LATENCY].index;
      fft_trk_cp.sample <= cp_side_q[READ_LATENCY].blank ? '0 : buf_fft_rd_data[1];
      fft_trk_cp.last <= cp_side_q[READ_LATENCY].last;
      fft_trk_cp.lost <= cp_side_q[READ_LATENCY].lost;
    end
  end

endmodule
