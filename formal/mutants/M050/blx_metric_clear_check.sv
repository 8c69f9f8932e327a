// The engine clears the metric's counters before its first sample after reset
module blx_metric_clear_check (
    input logic clk,
    input logic rst_n,
    input logic in_clear,
    input logic in_valid_any
);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  logic cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cleared <= 1'b0;
    else if (in_clear) cleared <= 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      assert (cleared || in_clear || !in_valid_any);
    end
  end

endmodule

bind blx_acq_metric blx_metric_clear_check u_clear_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_clear    (in_clear),
    .in_valid_any(|in_valid)
);
