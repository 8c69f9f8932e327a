// Assertions for the sample buffer
`ifndef SYNTHESIS
module blx_sample_buf_checker
  import blx_pkg::*;
#(
    parameter int NUM_CLIENTS = 10
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      ingest_buf_wr_valid,
    input logic          [   STREAM_W-1:0]           ingest_buf_wr_stream,
    input logic          [TILE_ADDR_W-1:0]           ingest_buf_wr_addr,
    input logic          [       IQ_W-1:0]           ingest_buf_wr_data,
    input logic          [NUM_CLIENTS-1:0]           client_buf_rd_valid,
    input blx_tile_req_t [NUM_CLIENTS-1:0]           client_buf_rd_req,
    input logic          [NUM_CLIENTS-1:0][IQ_W-1:0] buf_client_rd_data
);

  // Two clients on one tile in the same cycle
  function automatic logic tile_shared(input logic [NUM_CLIENTS-1:0] valid,
                                       input blx_tile_req_t [NUM_CLIENTS-1:0] req);
    logic shared;
    shared = 1'b0;
    for (int i = 0; i < NUM_CLIENTS; i++) begin
      for (int j = i + 1; j < NUM_CLIENTS; j++) begin
        if (valid[i] && valid[j] && (req[i].stream == req[j].stream)) begin
          shared = 1'b1;
        end
      end
    end
    return shared;
  endfunction

  logic tile_conflict;

  assign tile_conflict = tile_shared(client_buf_rd_valid, client_buf_rd_req);

  a_one_reader_per_tile :
  assert property (@(posedge clk) disable iff (!rst_n) !tile_conflict)
  else $error("two clients read one tile in the same cycle");

  // Reads of the word being written
  // The old word that the macro model returns here is only our assumption about the platform's
  // macro, so the buffer must not rely on it. The intactness rule keeps readers off these words.
  logic [NUM_CLIENTS-1:0] client_reads_written_word;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    assign client_reads_written_word[c] = ingest_buf_wr_valid && client_buf_rd_valid[c]
        && (client_buf_rd_req[c].stream == ingest_buf_wr_stream)
        && (client_buf_rd_req[c].addr == ingest_buf_wr_addr);

    a_no_x_request :
    assert property (@(posedge clk) disable iff (!rst_n) client_buf_rd_valid[c] |-> !$isunknown(
        client_buf_rd_req[c]
    ));

    a_no_read_of_written_word :
    assert property (@(posedge clk) disable iff (!rst_n) !client_reads_written_word[c])
    else
      $error(
          "client %0d read stream %0d address %0d in the cycle it was written",
          c,
          ingest_buf_wr_stream,
          ingest_buf_wr_addr
      );
  end

  // Shadow copy of the tiles
  // The tiles keep their words through a reset, so the copy does too. A word is compared only
  // once it has been written, because the tiles power up unknown.
  logic [IQ_W-1:0] shadow_word[NUM_STREAMS][TILE_DEPTH];
  logic shadow_written[NUM_STREAMS][TILE_DEPTH];

  initial begin
    for (int t = 0; t < NUM_STREAMS; t++) begin
      for (int a = 0; a < TILE_DEPTH; a++) begin
        shadow_written[t][a] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ingest_buf_wr_valid === 1'b1) begin
      shadow_word[ingest_buf_wr_stream][ingest_buf_wr_addr] <= ingest_buf_wr_data;
      shadow_written[ingest_buf_wr_stream][ingest_buf_wr_addr] <= 1'b1;
    end
  end

  // Read back two cycles after the request
  // The expected word is taken before the write of the request cycle, so a read that meets a
  // write to its own address returns the old word.
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_read
    logic            check_s1;
    logic            check_s2;
    logic [IQ_W-1:0] expect_word_s1;
    logic [IQ_W-1:0] expect_word_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_s1 <= 1'b0;
        check_s2 <= 1'b0;
      end else begin
        check_s1 <= client_buf_rd_valid[c]
            && shadow_written[client_buf_rd_req[c].stream][client_buf_rd_req[c].addr];
        check_s2 <= check_s1;
      end
    end

    always_ff @(posedge clk) begin
      expect_word_s1 <= shadow_word[client_buf_rd_req[c].stream][client_buf_rd_req[c].addr];
      expect_word_s2 <= expect_word_s1;
    end

    a_read_back :
    assert property (@(posedge clk) disable iff (!rst_n)
      check_s2 |-> buf_client_rd_data[c] == expect_word_s2)
    else
      $error("client %0d read %h, %h was written there", c, buf_client_rd_data[c], expect_word_s2);
  end

endmodule
`endif
