// Assertions for blx_reset_sync
`ifndef SYNTHESIS
module blx_reset_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  a_assert_async :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("synchronized reset released while the input reset is asserted");

  // Edges seen since the input reset last released
  logic [1:0] release_edges;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= '0;
    end else if (release_edges != 2'd2) begin
      release_edges <= release_edges + 1'b1;
    end
  end

  a_release_on_second_edge :
  assert property (@(posedge clk) rst_n |-> rst_sync_n == (release_edges == 2'd2))
  else $error("synchronized reset not released on the second edge");

endmodule
`endif
