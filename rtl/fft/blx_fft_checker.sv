// Assertions on the FFT unit's output streams
`ifndef SYNTHESIS
module blx_fft_checker
  import blx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fft_est_valid,
    input logic fft_est_antenna,
    input logic fft_exp_valid,
    input logic fft_exp_antenna,
    input logic fft_data_valid,
    input logic fft_data_antenna
);

  localparam int EST_BEATS = NUM_NULLS + NUM_PILOTS;
  localparam int DATA_DELAY = 2;

  // Estimation beats of a pass, counted up to its exponent beat
  int   est_count;
  int   data_left;
  logic data_antenna;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_count <= 0;
    end else if (fft_exp_valid) begin
      est_count <= int'(fft_est_valid);
    end else if (fft_est_valid) begin
      est_count <= est_count + 1;
    end
  end

  a_est_before_exp :
  assert property (@(posedge clk) disable iff (!rst_n) fft_exp_valid |-> est_count == EST_BEATS)
  else $error("exponent beat after %0d estimation beats", est_count);

  a_est_count :
  assert property (@(posedge clk) disable iff (!rst_n) fft_est_valid |-> est_count < EST_BEATS)
  else $error("more than %0d estimation beats in a pass", EST_BEATS);

  // Data beats: 20 consecutive, starting two cycles after the exponent beat
  a_data_after_exp :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_exp_valid |-> ##DATA_DELAY fft_data_valid [* NUM_DATA_BINS] ##1 !fft_data_valid)
  else $error("data beats do not follow the exponent beat");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_left <= 0;
    end else if (fft_exp_valid) begin
      data_left <= NUM_DATA_BINS + DATA_DELAY - 1;
      data_antenna <= fft_exp_antenna;
    end else if (data_left > 0) begin
      data_left <= data_left - 1;
    end
  end

  a_data_only_after_exp :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_data_valid |-> data_left > 0 && data_left <= NUM_DATA_BINS && !fft_exp_valid)
  else $error("data beat outside an exponent's window");

  a_data_antenna :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_data_valid |-> fft_data_antenna == data_antenna)
  else $error("data beat of the other antenna");

  // Antennas of a pass agree
  logic est_antenna;
  logic est_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_seen <= 1'b0;
    end else if (fft_exp_valid) begin
      est_seen <= fft_est_valid;
      est_antenna <= fft_est_antenna;
    end else if (fft_est_valid) begin
      est_seen <= 1'b1;
      est_antenna <= fft_est_antenna;
    end
  end

  a_exp_antenna :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_exp_valid && est_seen |-> fft_exp_antenna == est_antenna)
  else $error("exponent beat antenna differs from its estimation beats");

endmodule
`endif
