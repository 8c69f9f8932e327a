// Assertions for blx_cordic_vec
`ifndef SYNTHESIS
module blx_cordic_vec_checker #(
    parameter int IN_W = 18,
    parameter int ANGLE_W = 16,
    parameter int STAGES = 14,
    parameter int LATENCY = STAGES + 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic                      out_valid,
    input logic        [     IN_W:0] out_mag,
    input logic signed [ANGLE_W-1:0] out_angle
);

  // Expected out_valid, delayed here independently of the pipeline
  logic [LATENCY-1:0] expected_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid <= '0;
    end else begin
      expected_valid <= {expected_valid[LATENCY-2:0], in_valid};
    end
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("unknown out_valid");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expected_valid[LATENCY-1])
  else $error("out_valid is not in_valid delayed by %0d", LATENCY);

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_mag, out_angle}
  ))
  else $error("unknown CORDIC result");

endmodule
`endif
