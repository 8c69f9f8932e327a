// Proof harness of the ingest and sample buffer on one watched stream and tile address
module blx_ingest_formal
  import blx_pkg::*;
#(
    parameter int NUM_CLIENTS = 10
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_busy,
    input logic                            s_axis_sample_tvalid,
    input logic          [           31:0] s_axis_sample_tdata,
    input logic          [   STREAM_W-1:0] s_axis_sample_tdest,
    input logic          [NUM_CLIENTS-1:0] client_buf_rd_valid,
    input blx_tile_req_t [NUM_CLIENTS-1:0] client_buf_rd_req
);

  localparam int Q_LSB = 16;

  logic                                     s_axis_sample_tready;
  logic                                     ingest_hop_tick_valid;
  blx_tick_t                                ingest_hop_tick;
  logic      [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count;
  logic                                     ingest_buf_wr_valid;
  logic      [   STREAM_W-1:0]              ingest_buf_wr_stream;
  logic      [TILE_ADDR_W-1:0]              ingest_buf_wr_addr;
  logic      [       IQ_W-1:0]              ingest_buf_wr_data;
  logic      [NUM_CLIENTS-1:0][   IQ_W-1:0] buf_client_rd_data;

  blx_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_busy            (init_busy),
      .s_axis_sample_tvalid (s_axis_sample_tvalid),
      .s_axis_sample_tready (s_axis_sample_tready),
      .s_axis_sample_tdata  (s_axis_sample_tdata),
      .s_axis_sample_tdest  (s_axis_sample_tdest),
      .ingest_hop_tick_valid(ingest_hop_tick_valid),
      .ingest_hop_tick      (ingest_hop_tick),
      .ingest_count         (ingest_count),
      .ingest_buf_wr_valid  (ingest_buf_wr_valid),
      .ingest_buf_wr_stream (ingest_buf_wr_stream),
      .ingest_buf_wr_addr   (ingest_buf_wr_addr),
      .ingest_buf_wr_data   (ingest_buf_wr_data)
  );

  blx_sample_buf #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_sample_buf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingest_buf_wr_valid (ingest_buf_wr_valid),
      .ingest_buf_wr_stream(ingest_buf_wr_stream),
      .ingest_buf_wr_addr  (ingest_buf_wr_addr),
      .ingest_buf_wr_data  (ingest_buf_wr_data),
      .client_buf_rd_valid (client_buf_rd_valid),
      .client_buf_rd_req   (client_buf_rd_req),
      .buf_client_rd_data  (buf_client_rd_data)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_n_q <= rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Watched stream and tile address
  // Both start at any value and never change, so a proof on them covers every stream and word.
  logic [   STREAM_W-1:0] watch_stream;
  logic [TILE_ADDR_W-1:0] watch_addr;

  always_ff @(posedge clk) begin
    watch_stream <= watch_stream;
    watch_addr   <= watch_addr;
  end

  // One reader per tile, as the scheduler grants them
  always_comb begin
    for (int i = 0; i < NUM_CLIENTS; i++) begin
      for (int j = i + 1; j < NUM_CLIENTS; j++) begin
        if (client_buf_rd_valid[i] && client_buf_rd_valid[j]) begin
          assume (client_buf_rd_req[i].stream != client_buf_rd_req[j].stream);
        end
      end
    end
  end

  // Readers keep off the word being written, as the intactness rule keeps them
  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (ingest_buf_wr_valid && client_buf_rd_valid[c]) begin
        assume ((client_buf_rd_req[c].stream != ingest_buf_wr_stream) ||
                (client_buf_rd_req[c].addr != ingest_buf_wr_addr));
      end
    end
  end

  // Beats accepted on the watched stream, counted from the port
  logic               accept;
  logic               accept_watched;
  logic [COUNT_W-1:0] accepted;

  assign accept = s_axis_sample_tvalid && s_axis_sample_tready;
  assign accept_watched = accept && (s_axis_sample_tdest == watch_stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= '0;
    end else if (accept_watched) begin
      accepted <= accepted + COUNT_W'(1);
    end
  end

  // Expected write of every accepted beat, two cycles on
  typedef struct packed {
    logic                valid;
    logic                watched;
    logic [STREAM_W-1:0] stream;
    logic [COUNT_W-1:0]  count;
    logic [IQ_W-1:0]     data;
  } beat_t;

  beat_t beat_s0;
  beat_t beat_s1;
  beat_t beat_s2;

  assign beat_s0.valid = accept;
  assign beat_s0.watched = accept_watched;
  assign beat_s0.stream = s_axis_sample_tdest;
  assign beat_s0.count = accepted;
  assign beat_s0.data = {s_axis_sample_tdata[Q_LSB+:SAMPLE_W], s_axis_sample_tdata[0+:SAMPLE_W]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1 <= '0;
      beat_s2 <= '0;
    end else begin
      beat_s1 <= beat_s0;
      beat_s2 <= beat_s1;
    end
  end

  // Latest word written at the watched address of the watched tile
  logic            watch_written;
  logic [IQ_W-1:0] watch_word;
  logic            watch_write;

  assign watch_write = beat_s2.valid && beat_s2.watched &&
      (beat_s2.count[TILE_ADDR_W-1:0] == watch_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_written <= 1'b0;
    end else if (watch_write) begin
      watch_written <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_write) begin
      watch_word <= beat_s2.data;
    end
  end

  // Reads of the watched word and the word they must return
  logic [NUM_CLIENTS-1:0]           read_check_s1;
  logic [NUM_CLIENTS-1:0]           read_check_s2;
  logic [NUM_CLIENTS-1:0][IQ_W-1:0] read_expect_s1;
  logic [NUM_CLIENTS-1:0][IQ_W-1:0] read_expect_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_check_s1 <= '0;
      read_check_s2 <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        read_check_s1[c] <= client_buf_rd_valid[c] && watch_written &&
            (client_buf_rd_req[c].stream == watch_stream) &&
            (client_buf_rd_req[c].addr == watch_addr);
      end
      read_check_s2 <= read_check_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      read_expect_s1[c] <= watch_word;
    end
    read_expect_s2 <= read_expect_s1;
  end

  // Properties
  always_comb begin
    // Nothing accepted in reset or during the context clear
    if (!rst_n || init_busy) begin
      assert (!s_axis_sample_tready);
    end

    if (started && rst_n) begin
      // Never refused once reset and the clear are over
      if (rst_n_q && !init_busy) begin
        assert (s_axis_sample_tready);
      end

      // Each beat counts once against its own stream
      assert (ingest_count[watch_stream] + COUNT_W'(beat_s1.watched) == accepted);

      // Each beat is written once, two cycles on, at its count modulo the tile depth
      assert (ingest_buf_wr_valid == beat_s2.valid);
      assert (ingest_hop_tick_valid == beat_s2.valid);
      if (beat_s2.valid) begin
        assert (ingest_buf_wr_stream == beat_s2.stream);
        assert (ingest_buf_wr_data == beat_s2.data);
        assert (ingest_hop_tick.stream == beat_s2.stream);
      end
      if (beat_s2.valid && beat_s2.watched) begin
        assert (ingest_buf_wr_addr == beat_s2.count[TILE_ADDR_W-1:0]);
        assert (ingest_hop_tick.count == beat_s2.count);
      end

      // A read of the watched word returns it two cycles after the request
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (read_check_s2[c]) begin
          assert (buf_client_rd_data[c] == read_expect_s2[c]);
        end
      end

      // Reachable corners
      cover (beat_s1.watched && accept_watched);
      cover (client_buf_rd_valid[0] && (client_buf_rd_req[0].stream == watch_stream) &&
             (client_buf_rd_req[0].addr == watch_addr) && watch_written && ingest_buf_wr_valid &&
             (ingest_buf_wr_stream == watch_stream));
      cover (read_check_s2[NUM_CLIENTS-1] && ingest_buf_wr_valid &&
             (ingest_buf_wr_stream != watch_stream) && (ingest_buf_wr_addr == watch_addr));
    end
  end

  // Tile contents agree with the watched word
  // k-induction needs this to close because the word can sit in its tile for any time.
`ifdef BLX_FORMAL_INVARIANTS
  for (genvar t = 0; t < NUM_STREAMS; t++) begin : g_tile_word
    always_comb begin
      if (started && rst_n && watch_written && (watch_stream == STREAM_W'(t))) begin
        assert (u_sample_buf.g_tile[t].u_tile.g_macro.g_bank[0].g_column[0].g_rf128.u_macro.mem[
            watch_addr][IQ_W-1:0] == watch_word);
      end
    end
  end
`endif

endmodule
