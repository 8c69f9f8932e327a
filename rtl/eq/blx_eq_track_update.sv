// Update side of decision-directed channel tracking. The implied channel D of each combined
// decision feeds the decision angle, which sums D times the conjugate turned channel over the job
// and makes it a unit phasor R, and the write pass, which holds each bin until R is known and then
// stores G' = B + ((D - B) >>> s) per bin, with B the turned channel times R.
module blx_eq_track_update
  import blx_pkg::*;
  import blx_eq_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                 dec_track_valid,
    input logic                                 dec_track_first,
    input logic                                 dec_track_last,
    input logic                                 dec_track_burst,
    input logic                                 dec_track_over,
    input blx_eq_point_t                        dec_track_point,
    input blx_eq_track_job_t                    record_track_job,
    input blx_eq_track_bin_t [NUM_ANTENNAS-1:0] record_track_bin,

    output logic                                ram_write_valid,
    output logic          [EQ_TRACK_ADDR_W-1:0] ram_write_addr,
    output blx_eq_track_t                       ram_write_data,

    output logic                 stream_write_valid,
    output logic [ STREAM_W-1:0] stream_write_index,
    output logic                 stream_write_seeded,
    output logic [EQ_PEXP_W-1:0] stream_write_exp
);

  // Implied channel
  logic implied_valid;
  logic implied_first;
  logic implied_last;
  blx_eq_track_wait_job_t implied_job;
  blx_eq_track_wait_t [NUM_ANTENNAS-1:0] implied_bin;
  blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] implied_angle_value;
  blx_eq_track_corr_copies_t [NUM_ANTENNAS-1:0] implied_angle_base;

  blx_eq_track_implied #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_implied (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dec_track_valid     (dec_track_valid),
      .dec_track_first     (dec_track_first),
      .dec_track_last      (dec_track_last),
      .dec_track_burst     (dec_track_burst),
      .dec_track_over      (dec_track_over),
      .dec_track_point     (dec_track_point),
      .record_track_job    (record_track_job),
      .record_track_bin    (record_track_bin),
      .implied_update_valid(implied_valid),
      .implied_update_first(implied_first),
      .implied_update_last (implied_last),
      .implied_update_job  (implied_job),
      .implied_update_bin  (implied_bin),
      .implied_angle_value (implied_angle_value),
      .implied_angle_base  (implied_angle_base)
  );

  // Decision angle and R
  blx_eq_track_turn_copies_t angle_write_turn;

  blx_eq_track_angle #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_angle (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .implied_angle_valid      (implied_valid),
      .implied_angle_first      (implied_first),
      .implied_angle_last       (implied_last),
      .implied_angle_state_valid(implied_job.job.state_valid),
      .implied_angle_erased     (implied_job.erased),
      .implied_angle_value      (implied_angle_value),
      .implied_angle_base       (implied_angle_base),
      .angle_write_turn         (angle_write_turn)
  );

  // Wait and write pass
  blx_eq_track_write #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_write (
      .clk                (clk),
      .rst_n              (rst_n),
      .implied_write_valid(implied_valid),
      .implied_write_job  (implied_job),
      .implied_write_bin  (implied_bin),
      .angle_write_turn   (angle_write_turn),
      .ram_write_valid    (ram_write_valid),
      .ram_write_addr     (ram_write_addr),
      .ram_write_data     (ram_write_data),
      .stream_write_valid (stream_write_valid),
      .stream_write_index (stream_write_index),
      .stream_write_seeded(stream_write_seeded),
      .stream_write_exp   (stream_write_exp)
  );

endmodule
