// Assertions for blx_ram_1r1w
`ifndef SYNTHESIS
module blx_ram_1r1w_checker #(
    parameter int DEPTH = 128
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // The wrapper has no reset, so enables are only checked once they are known. The first edge is
  // not checked either, because a reset held from time zero without an edge takes effect only
  // there, and a test that starts from a random state then samples that state, whose address can
  // lie past the end of a table that is not a power of two deep.
  logic past_first_edge;

  initial past_first_edge = 1'b0;

  always @(posedge clk) past_first_edge <= 1'b1;

  a_wr_addr_range :
  assert property (@(posedge clk) past_first_edge && wr_en === 1'b1
      |-> !$isunknown(wr_addr) && (32'(wr_addr) < DEPTH))
  else $error("write address %0d out of range", wr_addr);

  a_rd_addr_range :
  assert property (@(posedge clk) past_first_edge && rd_en === 1'b1
      |-> !$isunknown(rd_addr) && (32'(rd_addr) < DEPTH))
  else $error("read address %0d out of range", rd_addr);

  // The macros' behaviour for a read of the word being written is not described, so no client may
  // depend on it. The wrapper's own test reads such words on purpose to check the models.
`ifndef BLX_RAM_COLLISION_TEST
  a_no_read_of_written_word :
  assert property (@(posedge clk) wr_en === 1'b1 && rd_en === 1'b1 |-> rd_addr != wr_addr)
  else $error("read of word %0d in the cycle it is written", rd_addr);
`endif

endmodule
`endif
