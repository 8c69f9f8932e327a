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

  // Set by a fall of rst_n, cleared by the next edge with rst_n high
  logic fell_since_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fell_since_edge <= 1'b1;
    end else begin
      fell_since_edge <= 1'b0;
    end
  end

  // A pulse too short to clear the flops may leave the output high, so the release is checked
  // at the rise and the assertion only after a fall of rst_n.
  a_release_on_second_edge :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(release_edges) == 2'd1 && rst_n)
  else $error("synchronized reset not released on the second edge");

  a_held_after_release :
  assert property (@(posedge clk) rst_n && release_edges == 2'd2 && !fell_since_edge |-> rst_sync_n)
  else $error("synchronized reset not released two edges after the input reset");

  a_assert_only_on_reset :
  assert property (@(posedge clk) $fell(rst_sync_n) |-> fell_since_edge)
  else $error("synchronized reset asserted with no fall of the input reset");

endmodule
`endif
