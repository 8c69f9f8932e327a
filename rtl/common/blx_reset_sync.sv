// Reset synchronizer: asynchronous assertion, release on the second clock edge
module blx_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic meta_n;
  logic release_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_n    <= 1'b0;
      release_n <= 1'b0;
    end else begin
      meta_n    <= 1'b1;
      release_n <= meta_n;
    end
  end

  // Only the flop drives the block's clears. A pulse on rst_n too short to clear the flops then
  // resets nothing, where a path from the pin would reach some clears of the tree and not others.
  assign rst_sync_n = release_n;

endmodule
