// Sample buffer unit test: read latency and data per client, and the shared-tile check
module tb_sample_buf;
  import blx_pkg::*;

  localparam int NUM_CLIENTS = 10;
  localparam int WATCHDOG_CYCLES = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
  end

  logic                                      wr_valid;
  logic          [   STREAM_W-1:0]           wr_stream;
  logic          [TILE_ADDR_W-1:0]           wr_addr;
  logic          [       IQ_W-1:0]           wr_data;
  logic          [NUM_CLIENTS-1:0]           rd_valid;
  blx_tile_req_t [NUM_CLIENTS-1:0]           rd_req;
  logic          [NUM_CLIENTS-1:0][IQ_W-1:0] rd_data;

  blx_sample_buf #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingest_buf_wr_valid (wr_valid),
      .ingest_buf_wr_stream(wr_stream),
      .ingest_buf_wr_addr  (wr_addr),
      .ingest_buf_wr_data  (wr_data),
      .client_buf_rd_valid (rd_valid),
      .client_buf_rd_req   (rd_req),
      .buf_client_rd_data  (rd_data)
  );

  // A second checker, held in reset so its assertions stay quiet, shows the shared-tile flag and
  // the flag of a read of the word being written
  logic                            probe_valid_any;
  logic          [NUM_CLIENTS-1:0] probe_valid;
  blx_tile_req_t [NUM_CLIENTS-1:0] probe_req;
  logic                            probe_wr_valid;
  logic          [   STREAM_W-1:0] probe_wr_stream;
  logic          [TILE_ADDR_W-1:0] probe_wr_addr;

  blx_sample_buf_checker #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_probe (
      .clk                 (clk),
      .rst_n               (1'b0),
      .ingest_buf_wr_valid (probe_wr_valid),
      .ingest_buf_wr_stream(probe_wr_stream),
      .ingest_buf_wr_addr  (probe_wr_addr),
      .client_buf_rd_valid (probe_valid),
      .client_buf_rd_req   (probe_req)
  );

  // Model memory and the reads in flight
  logic [IQ_W-1:0] memory              [NUM_STREAMS][TILE_DEPTH];
  bit              written             [NUM_STREAMS][TILE_DEPTH];
  int              due_cycle           [NUM_CLIENTS][         $];
  logic [IQ_W-1:0] due_word            [NUM_CLIENTS][         $];
  bit              due_known           [NUM_CLIENTS][         $];
  int              reads_checked = 0;
  int              same_tile_reads = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (due_cycle[c].size() != 0 && due_cycle[c][0] == cycle) begin
          automatic logic [IQ_W-1:0] word = due_word[c].pop_front();
          automatic bit known = due_known[c].pop_front();
          void'(due_cycle[c].pop_front());
          if (known && rd_data[c] !== word) begin
            $error("client %0d read %h, expected %h", c, rd_data[c], word);
            errors++;
          end
          reads_checked++;
        end
      end

      // A read sees the tile as it was before this cycle's write
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (rd_valid[c]) begin
          automatic int s = int'(rd_req[c].stream);
          automatic int a = int'(rd_req[c].addr);
          due_cycle[c].push_back(cycle + 2);
          due_word[c].push_back(memory[s][a]);
          due_known[c].push_back(written[s][a]);
          if (wr_valid && int'(wr_stream) == s) same_tile_reads++;
        end
      end
      if (wr_valid) begin
        memory[wr_stream][wr_addr]  = wr_data;
        written[wr_stream][wr_addr] = 1;
      end
    end
  end

  // Readers keep off the word being written, as the intactness rule keeps them at the top
  task automatic random_cycle(int read_percent, bit same_tile);
    int streams[NUM_STREAMS];
    @(negedge clk);
    wr_valid  = ($urandom_range(99) < 80);
    wr_stream = STREAM_W'($urandom_range(NUM_STREAMS - 1));
    wr_addr   = TILE_ADDR_W'($urandom_range(TILE_DEPTH - 1));
    wr_data   = IQ_W'($urandom());
    for (int s = 0; s < NUM_STREAMS; s++) streams[s] = s;
    streams.shuffle();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      rd_valid[c] = ($urandom_range(99) < read_percent);
      rd_req[c].stream = STREAM_W'(streams[c]);
      rd_req[c].addr = TILE_ADDR_W'($urandom_range(TILE_DEPTH - 1));
    end
    if (same_tile) begin
      rd_valid[0] = 1'b1;
      rd_req[0].stream = wr_stream;
      for (int c = 1; c < NUM_CLIENTS; c++) begin
        if (rd_req[c].stream == wr_stream) rd_valid[c] = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (rd_req[c].stream == wr_stream && rd_req[c].addr == wr_addr) begin
        rd_req[c].addr = wr_addr + TILE_ADDR_W'($urandom_range(TILE_DEPTH - 1, 1));
      end
    end
  endtask

  // Every tile is a register-file macro
  initial begin
    #1;
    if ($bits(
            u_dut.g_tile[0].u_tile.g_macro.g_bank[0].g_column[0].g_rf128.u_macro.rdata_out
        ) != 64 || $bits(
            u_dut.g_tile[NUM_STREAMS-1].u_tile.g_macro.g_bank[0].g_column[0].g_rf128.u_macro.rdata_out
        ) != 64) begin
      $error("sample tiles are not on fakeregfile_128x64 macros");
      errors++;
    end
  end

  task automatic check_probe(bit expect_conflict);
    #1;
    if (u_probe.tile_conflict !== expect_conflict) begin
      $error("shared-tile flag %0d, expected %0d", u_probe.tile_conflict, expect_conflict);
      errors++;
    end
  endtask

  task automatic check_written_word_probe(logic [NUM_CLIENTS-1:0] expect_flags);
    #1;
    if (u_probe.client_reads_written_word !== expect_flags) begin
      $error("written-word flags %b, expected %b", u_probe.client_reads_written_word, expect_flags);
      errors++;
    end
  endtask

  initial begin
    wr_valid = 1'b0;
    wr_stream = '0;
    wr_addr = '0;
    wr_data = '0;
    rd_valid = '0;
    rd_req = '0;
    probe_valid = '0;
    probe_req = '0;
    probe_wr_valid = 1'b0;
    probe_wr_stream = '0;
    probe_wr_addr = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int a = 0; a < TILE_DEPTH; a++) written[s][a] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fill every tile, then mixed traffic
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int a = 0; a < TILE_DEPTH; a++) begin
        @(negedge clk);
        wr_valid  = 1'b1;
        wr_stream = STREAM_W'(s);
        wr_addr   = TILE_ADDR_W'(a);
        wr_data   = IQ_W'($urandom());
        rd_valid  = '0;
      end
    end
    for (int i = 0; i < 6000; i++) random_cycle(60, (i % 7) == 0);
    @(negedge clk);
    wr_valid = 1'b0;
    rd_valid = '0;
    repeat (4) @(negedge clk);

    // Shared-tile flag
    @(negedge clk);
    probe_valid = '0;
    probe_valid[1] = 1'b1;
    probe_valid[6] = 1'b1;
    probe_req[1].stream = 5'd9;
    probe_req[6].stream = 5'd9;
    probe_req[1].addr = 7'd3;
    probe_req[6].addr = 7'd100;
    check_probe(1'b1);
    @(negedge clk);
    probe_req[6].stream = 5'd10;
    check_probe(1'b0);
    @(negedge clk);
    probe_valid[6] = 1'b0;
    probe_req[6].stream = 5'd9;
    check_probe(1'b0);

    // Read-of-written-word flag: same word, then another address, then another tile
    @(negedge clk);
    probe_valid = '0;
    probe_valid[4] = 1'b1;
    probe_req[4].stream = 5'd21;
    probe_req[4].addr = 7'd77;
    probe_wr_valid = 1'b1;
    probe_wr_stream = 5'd21;
    probe_wr_addr = 7'd77;
    check_written_word_probe(NUM_CLIENTS'(1) << 4);
    @(negedge clk);
    probe_req[4].addr = 7'd78;
    check_written_word_probe('0);
    @(negedge clk);
    probe_req[4].addr   = 7'd77;
    probe_req[4].stream = 5'd20;
    check_written_word_probe('0);
    @(negedge clk);
    probe_req[4].stream = 5'd21;
    probe_wr_valid = 1'b0;
    check_written_word_probe('0);

    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (due_cycle[c].size() != 0) begin
        $error("client %0d: %0d reads never returned", c, due_cycle[c].size());
        errors++;
      end
    end
    if (same_tile_reads < 100) begin
      $error("only %0d reads of the tile being written", same_tile_reads);
      errors++;
    end
    $display("%0d reads checked, %0d of the tile being written", reads_checked, same_tile_reads);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
