// Ingest unit test: counts, tile writes, ticks and TREADY around reset and the context clear
module tb_ingest;
  import blx_pkg::*;

  localparam int WATCHDOG_CYCLES = 60_000;
  localparam int INIT_CYCLES = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  logic                                     init_busy;
  logic                                     tvalid;
  logic                                     tready;
  logic      [           31:0]              tdata;
  logic      [   STREAM_W-1:0]              tdest;
  logic                                     tick_valid;
  blx_tick_t                                tick;
  logic      [NUM_STREAMS-1:0][COUNT_W-1:0] count;
  logic                                     wr_valid;
  logic      [   STREAM_W-1:0]              wr_stream;
  logic      [TILE_ADDR_W-1:0]              wr_addr;
  logic      [       IQ_W-1:0]              wr_data;

  blx_ingest u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_busy            (init_busy),
      .s_axis_sample_tvalid (tvalid),
      .s_axis_sample_tready (tready),
      .s_axis_sample_tdata  (tdata),
      .s_axis_sample_tdest  (tdest),
      .ingest_hop_tick_valid(tick_valid),
      .ingest_hop_tick      (tick),
      .ingest_count         (count),
      .ingest_buf_wr_valid  (wr_valid),
      .ingest_buf_wr_stream (wr_stream),
      .ingest_buf_wr_addr   (wr_addr),
      .ingest_buf_wr_data   (wr_data)
  );

  // Model
  typedef struct {
    int          stream;
    longint      count;
    logic [23:0] word;
    int          due;
  } write_t;

  write_t expected                [          $];
  longint model_count             [NUM_STREAMS];
  longint visible_count           [NUM_STREAMS];
  int     accepted = 0;
  int     back_to_back = 0;
  int     last_accept_cycle = -10;
  int     last_accept_stream = -1;

  // Reference: accept, count, then the write and tick two cycles on
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      for (int s = 0; s < NUM_STREAMS; s++) begin
        model_count[s]   = 0;
        visible_count[s] = 0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (longint'(count[s]) != visible_count[s]) begin
          $error("stream %0d count %0d, expected %0d", s, count[s], visible_count[s]);
          errors++;
        end
      end
      if (wr_valid) begin
        if (expected.size() == 0) begin
          $error("write without an accepted beat");
          errors++;
        end else begin
          automatic write_t w = expected.pop_front();
          if (int'(wr_stream) != w.stream || wr_addr != TILE_ADDR_W'(w.count) || wr_data != w.word ||
              !tick_valid || int'(tick.stream) != w.stream || longint'(tick.count) != w.count ||
              cycle != w.due) begin
            $error(
                "write stream %0d addr %0d data %h tick %0d/%0d at %0d, expected stream %0d count %0d data %h at %0d",
                wr_stream, wr_addr, wr_data, tick.stream, tick.count, cycle, w.stream, w.count,
                w.word, w.due);
            errors++;
          end
        end
      end else if (tick_valid) begin
        $error("tick without a write");
        errors++;
      end
      for (int s = 0; s < NUM_STREAMS; s++) visible_count[s] = model_count[s];
      if (tvalid && tready) begin
        automatic write_t w;
        w.stream = int'(tdest);
        w.count = model_count[tdest];
        w.word = {tdata[27:16], tdata[11:0]};
        w.due = cycle + 2;
        expected.push_back(w);
        if (last_accept_cycle == cycle - 1 && last_accept_stream == int'(tdest)) back_to_back++;
        last_accept_cycle  = cycle;
        last_accept_stream = int'(tdest);
        model_count[tdest] = (model_count[tdest] + 1) % 64'h1_0000_0000;
        accepted++;
      end
    end
  end

  // TREADY is low in reset and during the context clear, high otherwise
  always @(posedge clk) begin
    if ((!rst_n || init_busy) && tready) begin
      $error("TREADY high during reset or the context clear");
      errors++;
    end
    if (rst_n && !init_busy && $past(rst_n) && !tready) begin
      $error("TREADY low outside reset and the context clear");
      errors++;
    end
  end

  task automatic drive_random(int cycles, int repeat_percent);
    int stream = 0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      tvalid = ($urandom_range(99) < 75);
      if ($urandom_range(99) >= repeat_percent) stream = $urandom_range(NUM_STREAMS - 1);
      tdest = STREAM_W'(stream);
      tdata = $urandom();
    end
    @(negedge clk);
    tvalid = 1'b0;
  endtask

  // Reset sequence: reset, then the context clear, with a beat offered throughout
  task automatic reset_and_clear(int reset_cycles, bit busy_in_reset);
    @(negedge clk);
    rst_n = 1'b0;
    init_busy = busy_in_reset;
    tvalid = 1'b1;
    tdest = STREAM_W'(3);
    tdata = 32'h0ABC_0123;
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;
    init_busy = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);
    init_busy = 1'b0;
  endtask

  initial begin
    init_busy = 1'b1;
    tvalid = 1'b0;
    tdata = '0;
    tdest = '0;

    // First access in the first cycle after the clear
    reset_and_clear(4, 1'b1);
    @(negedge clk);
    tvalid = 1'b0;
    if (accepted != 1) begin
      $error("beat offered in the first ready cycle not accepted exactly once (%0d)", accepted);
      errors++;
    end

    drive_random(3000, 60);

    // Long runs of one stream
    drive_random(200, 100);

    // Reset in mid-traffic
    fork
      drive_random(400, 30);
      begin
        repeat (150) @(negedge clk);
        reset_and_clear(3, 1'b0);
      end
    join

    drive_random(2000, 80);
    repeat (10) @(negedge clk);

    if (expected.size() != 0) begin
      $error("%0d accepted beats never written", expected.size());
      errors++;
    end
    if (back_to_back < 100) begin
      $error("only %0d back-to-back beats of one stream", back_to_back);
      errors++;
    end
    $display("%0d beats accepted, %0d back to back on one stream", accepted, back_to_back);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
