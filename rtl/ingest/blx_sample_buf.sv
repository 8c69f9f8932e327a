// Sample buffer.
// One 128-word tile per stream, written only by the ingest. Each tile's read port is driven by
// whichever client addresses it, and the scheduler makes sure that is at most one at a time.
// Read data reaches the client exactly two cycles after its request: the RAM read, then a
// register after the per-client tile select.
module blx_sample_buf
  import blx_pkg::*;
#(
    parameter int NUM_CLIENTS = 10
) (
    input logic clk,
    input logic rst_n,

    input logic                   ingest_buf_wr_valid,
    input logic [   STREAM_W-1:0] ingest_buf_wr_stream,
    input logic [TILE_ADDR_W-1:0] ingest_buf_wr_addr,
    input logic [       IQ_W-1:0] ingest_buf_wr_data,

    input  logic          [NUM_CLIENTS-1:0]           client_buf_rd_valid,
    input  blx_tile_req_t [NUM_CLIENTS-1:0]           client_buf_rd_req,
    output logic          [NUM_CLIENTS-1:0][IQ_W-1:0] buf_client_rd_data
);

  logic [NUM_STREAMS-1:0][    IQ_W-1:0] tile_rd_data;
  logic [NUM_CLIENTS-1:0]               rd_valid_s1;
  logic [NUM_CLIENTS-1:0][STREAM_W-1:0] rd_stream_s1;

  // Tiles
  for (genvar t = 0; t < NUM_STREAMS; t++) begin : g_tile
    logic                   tile_wr_en;
    logic                   tile_rd_en;
    logic [TILE_ADDR_W-1:0] tile_rd_addr;

    assign tile_wr_en = ingest_buf_wr_valid && (ingest_buf_wr_stream == STREAM_W'(t));

    // Read port owner, an AND-OR select because at most one client addresses the tile
    always_comb begin
      tile_rd_en   = 1'b0;
      tile_rd_addr = '0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (client_buf_rd_valid[c] && (client_buf_rd_req[c].stream == STREAM_W'(t))) begin
          tile_rd_en   = 1'b1;
          tile_rd_addr = tile_rd_addr | client_buf_rd_req[c].addr;
        end
      end
    end

    blx_ram_1r1w #(
        .DEPTH(TILE_DEPTH),
        .WIDTH(IQ_W)
    ) u_tile (
        .clk    (clk),
        .wr_en  (tile_wr_en),
        .wr_addr(ingest_buf_wr_addr),
        .wr_data(ingest_buf_wr_data),
        .rd_en  (tile_rd_en),
        .rd_addr(tile_rd_addr),
        .rd_data(tile_rd_data[t])
    );
  end

  // Client return path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= '0;
    end else begin
      rd_valid_s1 <= client_buf_rd_valid;
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (client_buf_rd_valid[c]) begin
        rd_stream_s1[c] <= client_buf_rd_req[c].stream;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_valid_s1[c]) begin
        buf_client_rd_data[c] <= tile_rd_data[rd_stream_s1[c]];
      end
    end
  end

endmodule
