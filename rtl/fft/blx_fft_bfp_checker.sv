// Assertions for the FFT output stage
`ifndef SYNTHESIS
module blx_fft_bfp_checker
  import blx_pkg::*;
#(
    parameter int JOB_DEPTH = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       job_valid,
    input logic       job_pop,
    input logic       core_valid,
    input logic [4:0] core_index,
    input logic       buffer_wr_en,
    input logic       buffer_rd_en,
    // Only the half bit of the addresses matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [5:0] buffer_wr_addr,
    input logic [5:0] buffer_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       read_active,
    input logic       read_half
);

  localparam int READ_WINDOW = 32;

  // Job queue occupancy
  int jobs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs <= 0;
    end else begin
      jobs <= jobs + int'(job_valid) - int'(job_pop);
    end
  end

  a_job_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> jobs < JOB_DEPTH)
  else $error("FFT job queue overflow");

  a_job_queue_filled :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> jobs > 0)
  else $error("FFT pass with no job in the queue");

  // Core output comes as whole passes
  a_core_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_valid && core_index != 5'(FFT_LEN - 1)
        |=> core_valid && core_index == $past(
      core_index
  ) + 5'd1)
  else $error("core output pass broken");

  // R10: every data bin is read within 32 cycles of the last write into its half, and a half
  // is never written while it is being read
  longint cycle;
  longint last_write[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      last_write[0] <= 0;
      last_write[1] <= 0;
    end else begin
      cycle <= cycle + 1;
      if (buffer_wr_en) begin
        last_write[buffer_wr_addr[5]] <= cycle;
      end
    end
  end

  a_read_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_rd_en |-> cycle - last_write[buffer_rd_addr[5]] <= longint'(READ_WINDOW))
  else
    $error(
        "bin read %0d cycles after the last write of its half",
        $sampled(
            cycle
        ) - $sampled(
            last_write[buffer_rd_addr[5]]
        )
    );

  a_no_write_under_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_wr_en && read_active |-> buffer_wr_addr[5] != read_half)
  else $error("bin buffer half written while it is read");

endmodule
`endif
