// Behavioural sample tiles for the pool testbench, read data two cycles after the request
module acq_tile_model
  import blx_pkg::*;
#(
    parameter int NUM_CLIENTS = NUM_ENGINES * MAX_ANTENNAS
) (
    input  logic                                              clk,
    input  logic          [MAX_ANTENNAS-1:0]                  wr_valid,
    input  logic          [MAX_ANTENNAS-1:0][   STREAM_W-1:0] wr_stream,
    input  logic          [MAX_ANTENNAS-1:0][TILE_ADDR_W-1:0] wr_addr,
    input  logic          [MAX_ANTENNAS-1:0][       IQ_W-1:0] wr_data,
    input  logic          [ NUM_CLIENTS-1:0]                  rd_valid,
    input  blx_tile_req_t [ NUM_CLIENTS-1:0]                  rd_req,
    output logic          [ NUM_CLIENTS-1:0][       IQ_W-1:0] rd_data
);

  logic [IQ_W-1:0] mem[NUM_STREAMS][TILE_DEPTH];
  logic [NUM_CLIENTS-1:0][IQ_W-1:0] read_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANTENNAS; a++) begin
      if (wr_valid[a]) begin
        mem[wr_stream[a]][wr_addr[a]] <= wr_data[a];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      read_q[c]  <= rd_valid[c] ? mem[rd_req[c].stream][rd_req[c].addr] : 'x;
      rd_data[c] <= read_q[c];
    end
  end

endmodule
