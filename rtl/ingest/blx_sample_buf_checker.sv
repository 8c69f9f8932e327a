// Assertions for the sample buffer
`ifndef SYNTHESIS
module blx_sample_buf_checker
  import blx_pkg::*;
#(
    parameter int NUM_CLIENTS = 10
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic          [NUM_CLIENTS-1:0] client_buf_rd_valid,
    input blx_tile_req_t [NUM_CLIENTS-1:0] client_buf_rd_req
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

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    a_no_x_request :
    assert property (@(posedge clk) disable iff (!rst_n) client_buf_rd_valid[c] |-> !$isunknown(
        client_buf_rd_req[c]
    ));
  end

endmodule
`endif
