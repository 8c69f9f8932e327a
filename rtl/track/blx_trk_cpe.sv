// Common-phase angle of one pilot correlation at a time
module blx_trk_cpe
  import blx_pkg::*;
#(
    parameter int ANGLE_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cpe_valid,
    // Symbol and first-of-hop are handled by the caller
    /* verilator lint_off UNUSEDSIGNAL */
    input  blx_cpe_t                  cpe,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      cpe_busy,
    output logic                      angle_valid,
    output logic        [ LINK_W-1:0] angle_link,
    output logic        [EPOCH_W-1:0] angle_epoch,
    output logic        [  HOP_W-1:0] angle_hop,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int CORDIC_IN_W = BIN_W + 2;

  // Inputs held in flops for the CORDIC
  logic cordic_valid;
  logic signed [CORDIC_IN_W-1:0] cordic_x;
  logic signed [CORDIC_IN_W-1:0] cordic_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid <= 1'b0;
      cpe_busy <= 1'b0;
    end else begin
      cordic_valid <= cpe_valid;
      if (cpe_valid) begin
        cpe_busy <= 1'b1;
      end else if (angle_valid) begin
        cpe_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpe_valid) begin
      cordic_x <= CORDIC_IN_W'(cpe.corr_re);
      cordic_y <= CORDIC_IN_W'(cpe.corr_im);
      angle_link <= cpe.link;
      angle_epoch <= cpe.epoch;
      angle_hop <= cpe.hop;
    end
  end

  // The magnitude output of the CORDIC is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_IN_W:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  blx_cordic_vec #(
      .IN_W   (CORDIC_IN_W),
      .ANGLE_W(ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_valid),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .out_valid(angle_valid),
      .out_mag  (magnitude),
      .out_angle(angle)
  );

endmodule
