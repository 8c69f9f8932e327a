// Assertions for blx_cordic_vec
`ifndef SYNTHESIS
module blx_cordic_vec_checker #(
    parameter int IN_W = 18,
    parameter int ANGLE_W = 16,
    parameter int STAGES = 14,
    parameter int LATENCY = STAGES + 3,
    parameter int XY_W = IN_W + 6,
    parameter int ROTATE_COPIES = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         in_valid,
    input logic                                         out_valid,
    input logic        [     IN_W:0]                    out_mag,
    input logic signed [ANGLE_W-1:0]                    out_angle,
    // Only the sign of each stage's y and the valid bits of the stages are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [LATENCY-1:0]                    valid_q,
    input logic signed [   XY_W-1:0]                    y_q      [STAGES+1],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ STAGES-1:0][ROTATE_COPIES-1:0] rotate_q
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

  // Every copy of a stage's direction is the sign of the stage's y
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    a_rotate_copies :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[i] |->
        rotate_q[i] == {ROTATE_COPIES{y_q[i][XY_W-1]}})
    else $error("stage %0d: direction copies %b differ from the sign of y", i, rotate_q[i]);
  end

endmodule
`endif
