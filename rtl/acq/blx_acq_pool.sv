// Pool of four identical sync search engines.
// A grant goes to the lowest-numbered idle engine, and finished results leave one per cycle in
// rotating engine order. An engine stays busy until its result has left, so every grant yields
// exactly one result and no result waits in a shared queue.
module blx_acq_pool
  import blx_pkg::*;
  import blx_hopset_pkg::HOP_SLOTS;
  import blx_hopset_pkg::FLOOR_LEVEL_W;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,
    input logic sched_pool_grant_valid,
    input blx_search_t sched_pool_grant,
    // Floor level of each link's hop slot, by the parity of the hop counter
    input logic [MAX_LINKS-1:0][HOP_SLOTS-1:0][FLOOR_LEVEL_W-1:0] regs_pool_floor_level,
    input logic [NUM_STREAMS-1:0][COUNT_W-1:0] ingest_count,
    output logic pool_sched_ready,
    output logic [NUM_ENGINES*MAX_ANTENNAS-1:0] acq_buf_rd_valid,
    output blx_tile_req_t [NUM_ENGINES*MAX_ANTENNAS-1:0] acq_buf_rd_req,
    input logic [NUM_ENGINES*MAX_ANTENNAS-1:0][IQ_W-1:0] buf_acq_rd_data,
    output logic pool_result_valid,
    output blx_search_result_t pool_result
);

  logic [NUM_ENGINES-1:0] engine_idle;
  logic [NUM_ENGINES-1:0] engine_start;
  logic [NUM_ENGINES-1:0] engine_result_valid;
  logic [NUM_ENGINES-1:0] engine_result_ready;
  blx_search_result_t [NUM_ENGINES-1:0] engine_result;

  // Grant dispatch
  logic grant_accept;
  logic [NUM_ENGINES-1:0] first_idle;

  assign pool_sched_ready = !init_busy && (|engine_idle);
  assign grant_accept = sched_pool_grant_valid && pool_sched_ready;
  assign first_idle = engine_idle & (~engine_idle + 1'b1);
  assign engine_start = grant_accept ? first_idle : '0;

  // The grant's own hop slot gives the level that makes a miss quiet
  logic [FLOOR_LEVEL_W-1:0] grant_floor_level;

  assign grant_floor_level = regs_pool_floor_level[sched_pool_grant.link][sched_pool_grant.hop[0]];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    blx_acq_engine #(
        .NUM_ANTENNAS(NUM_ANTENNAS)
    ) u_engine (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .pool_engine_start       (engine_start[e]),
        .pool_engine_search      (sched_pool_grant),
        .pool_engine_floor_level (grant_floor_level),
        .ingest_count            (ingest_count),
        .engine_pool_idle        (engine_idle[e]),
        .engine_buf_rd_valid     (acq_buf_rd_valid[MAX_ANTENNAS*e+:MAX_ANTENNAS]),
        .engine_buf_rd_req       (acq_buf_rd_req[MAX_ANTENNAS*e+:MAX_ANTENNAS]),
        .buf_engine_rd_data      (buf_acq_rd_data[MAX_ANTENNAS*e+:MAX_ANTENNAS]),
        .engine_pool_result_valid(engine_result_valid[e]),
        .pool_engine_result_ready(engine_result_ready[e]),
        .engine_pool_result      (engine_result[e])
    );
  end

  // Result arbitration
  logic result_any;
  logic [$clog2(NUM_ENGINES)-1:0] result_index;

  blx_rr_arbiter #(
      .N(NUM_ENGINES)
  ) u_result_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (engine_result_valid),
      .grant_accept(1'b1),
      .grant       (engine_result_ready),
      .grant_valid (result_any),
      .grant_index (result_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_result_valid <= 1'b0;
    end else begin
      pool_result_valid <= result_any;
    end
  end

  always_ff @(posedge clk) begin
    if (result_any) begin
      pool_result <= engine_result[result_index];
    end
  end

endmodule
