// Assertions for the FFT feed
`ifndef SYNTHESIS
module blx_fft_feed_checker
  import blx_pkg::*;
#(
    parameter int GRANT_LATENCY_MAX = 4,
    parameter int SELECT_COPIES = 3
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           init_busy,
    input logic                                           trk_fft_job_valid,
    // Only the window fields of the descriptor are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input blx_fft_job_t                                   trk_fft_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                           fft_sched_ready,
    input logic                                           pending_valid,
    input logic          [SELECT_COPIES-1:0]              pending_to_lane_q,
    input logic                                           job_to_lane,
    input logic                                           pending_to_lane,
    input logic                                           lane_active,
    input logic          [              4:0]              lane_index,
    input logic                                           lane_antenna,
    input logic                                           lane_pass_end,
    input logic                                           cp_active,
    input logic          [              4:0]              cp_index,
    input logic          [              1:0]              fft_buf_rd_valid,
    input blx_tile_req_t [              1:0]              fft_buf_rd_req,
    input logic          [  NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    input logic                                           feed_core_valid,
    input logic          [              4:0]              feed_core_index
);

  localparam int CP_HEAD = 10;

  // Every copy of the stored job's select, formed a cycle ahead, is pending_to_lane
  a_pending_to_lane_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_to_lane_q == {SELECT_COPIES{pending_to_lane}})
  else $error("a copy of the stored job's select differs from pending_to_lane");

  // Jobs come only in answer to an offer, and always find room
  logic [GRANT_LATENCY_MAX-1:0] offer_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_history <= '0;
    end else begin
      offer_history <= GRANT_LATENCY_MAX'({offer_history, fft_sched_ready});
    end
  end

  a_job_after_offer :
  assert property (@(posedge clk) disable iff (!rst_n) trk_fft_job_valid |-> offer_history != '0)
  else $error("FFT job arrived more than %0d cycles after an offer", GRANT_LATENCY_MAX);

  a_job_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_fft_job_valid |-> !pending_valid)
  else $error("FFT job arrived while another job was waiting");

  a_no_offer_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !fft_sched_ready)
  else $error("offer during the context clear");

  // The two lanes never meet on one tile
  a_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_buf_rd_valid == 2'b11 |-> fft_buf_rd_req[0].stream != fft_buf_rd_req[1].stream)
  else $error("both FFT lanes read stream %0d", fft_buf_rd_req[0].stream);

  // Full sample counts of every read, followed beside the lanes
  logic [COUNT_W-1:0] pending_main_a;
  logic [COUNT_W-1:0] pending_main_b;
  logic [COUNT_W-1:0] pending_cp_a;
  logic [COUNT_W-1:0] pending_cp_b;
  logic [COUNT_W-1:0] lane_main_a;
  logic [COUNT_W-1:0] lane_main_b;
  logic [COUNT_W-1:0] lane_cp_a;
  logic [COUNT_W-1:0] lane_cp_b;
  logic [COUNT_W-1:0] cp_start;
  logic [COUNT_W-1:0] arrival_main_a;
  logic [COUNT_W-1:0] arrival_main_b;
  logic [COUNT_W-1:0] main_count;
  logic [COUNT_W-1:0] cp_count;
  logic [COUNT_W-1:0] main_count_q;
  logic [COUNT_W-1:0] cp_count_q;

  assign arrival_main_a = trk_fft_job.job.win_start_a + COUNT_W'($signed(trk_fft_job.shift));
  assign arrival_main_b = trk_fft_job.job.win_start_b + COUNT_W'($signed(trk_fft_job.shift));

  always_ff @(posedge clk) begin
    if (trk_fft_job_valid && !job_to_lane) begin
      pending_main_a <= arrival_main_a;
      pending_main_b <= arrival_main_b;
      pending_cp_a   <= trk_fft_job.job.win_start_a - COUNT_W'(CP_HEAD - FFT_BACKOFF);
      pending_cp_b   <= trk_fft_job.job.win_start_b - COUNT_W'(CP_HEAD - FFT_BACKOFF);
    end
    if (job_to_lane) begin
      lane_main_a <= arrival_main_a;
      lane_main_b <= arrival_main_b;
      lane_cp_a   <= trk_fft_job.job.win_start_a - COUNT_W'(CP_HEAD - FFT_BACKOFF);
      lane_cp_b   <= trk_fft_job.job.win_start_b - COUNT_W'(CP_HEAD - FFT_BACKOFF);
    end else if (pending_to_lane) begin
      lane_main_a <= pending_main_a;
      lane_main_b <= pending_main_b;
      lane_cp_a   <= pending_cp_a;
      lane_cp_b   <= pending_cp_b;
    end
    if (lane_pass_end) begin
      cp_start <= lane_antenna ? lane_cp_b : lane_cp_a;
    end
    main_count_q <= main_count;
    cp_count_q   <= cp_count;
  end

  // A job's first read is requested in the cycle it is placed
  always_comb begin
    if (job_to_lane) begin
      main_count = arrival_main_a;
    end else if (pending_to_lane) begin
      main_count = pending_main_a;
    end else begin
      main_count = (lane_antenna ? lane_main_b : lane_main_a) + COUNT_W'(lane_index);
    end
  end
  assign cp_count = cp_start + COUNT_W'(cp_index)
      + ((cp_index >= 5'(CP_HEAD)) ? COUNT_W'(FFT_LEN - CP_HEAD) : '0);

  // R6: nothing at or past the stream's next count is read, and the address is the count's
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] written;

    assign count   = (lane == 0) ? main_count_q : cp_count_q;
    assign written = ingest_count[fft_buf_rd_req[lane].stream];

    a_read_written :
    assert property (@(posedge clk) disable iff (!rst_n) fft_buf_rd_valid[lane] |-> $signed(
        written - count
    ) > 0)
    else
      $error(
          "lane %0d read count %0d of stream %0d, only %0d written",
          lane,
          $sampled(
              count
          ),
          $sampled(
              fft_buf_rd_req[lane].stream
          ),
          $sampled(
              written
          )
      );

    // A word is rewritten by the sample TILE_DEPTH counts later
    a_read_intact :
    assert property (@(posedge clk) disable iff (!rst_n) fft_buf_rd_valid[lane] |-> $signed(
        written - count
    ) <= TILE_DEPTH)
    else
      $error(
          "lane %0d read count %0d of stream %0d, rewritten at count %0d",
          lane,
          $sampled(
              count
          ),
          $sampled(
              fft_buf_rd_req[lane].stream
          ),
          $sampled(
              written
          )
      );

    a_read_address :
    assert property (@(posedge clk) disable iff (!rst_n)
      fft_buf_rd_valid[lane] |-> fft_buf_rd_req[lane].addr == count[TILE_ADDR_W-1:0])
    else
      $error(
          "lane %0d read address %0d for count %0d",
          lane,
          $sampled(
              fft_buf_rd_req[lane].addr
          ),
          $sampled(
              count
          )
      );
  end

  // The core sees whole passes in order
  a_pass_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) feed_core_valid && !$past(
      feed_core_valid
  ) |-> feed_core_index == '0)
  else $error("pass entered the core at index %0d", feed_core_index);

  a_pass_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    feed_core_valid && feed_core_index != 5'(FFT_LEN - 1)
        |=> feed_core_valid && feed_core_index == $past(
      feed_core_index
  ) + 5'd1)
  else $error("pass broken in the core input");

  a_lane_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_active && !lane_pass_end |=> lane_active)
  else $error("main lane stopped inside a pass");

  a_cp_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n) lane_pass_end |-> !cp_active)
  else $error("CP lane still busy at the end of a pass");

endmodule
`endif
