// Block exponent, bin buffer and output streams of the FFT.
// Bins leave the core in bit-reversed order. Nulls and pilots go out raw on the estimation
// stream at once, and data bins are written into one half of a ping-pong buffer while the
// magnitudes of the used bins are gathered. After the pass's last bin the exponent beat goes out
// and the 20 data bins are read back in data bin order as 16-bit mantissas.
module blx_fft_bfp
  import blx_pkg::*;
#(
    parameter int NUM_ANTENNAS = 1,
    parameter int JOB_DEPTH = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         job_valid,
    input  blx_fft_job_t                 job,
    input  logic                         lost_valid,
    input  logic                         lost,
    input  logic                         core_valid,
    input  logic         [BIN_IDX_W-1:0] core_index,
    input  logic                         core_antenna,
    input  logic signed  [RAW_BIN_W-1:0] core_re,
    input  logic signed  [RAW_BIN_W-1:0] core_im,
    output logic                         fft_est_valid,
    output logic                         fft_est_antenna,
    output blx_raw_bin_t                 fft_est_bin,
    output logic                         fft_exp_valid,
    output logic                         fft_exp_antenna,
    output logic         [    EXP_W-1:0] fft_exp,
    output blx_fft_job_t                 fft_exp_job,
    output logic                         fft_data_valid,
    output logic                         fft_data_antenna,
    output blx_bin_t                     fft_data_bin
);

  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int BUFFER_DEPTH = 2 * FFT_LEN;
  localparam int BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int DATA_INDEX_W = 5;

  // Bin plan, by FFT index
  localparam logic [FFT_LEN-1:0] NULL_MASK = 32'h000F_E001;
  localparam logic [FFT_LEN-1:0] PILOT_MASK = 32'h1020_0810;
  localparam logic [FFT_LEN-1:0] USED_MASK = ~NULL_MASK;
  // FFT index of data bin j
  function automatic logic [BIN_IDX_W-1:0] data_bin_index(input logic [DATA_INDEX_W-1:0] j);
    case (j)
      5'd0: return 5'd20;
      5'd1: return 5'd22;
      5'd2: return 5'd23;
      5'd3: return 5'd24;
      5'd4: return 5'd25;
      5'd5: return 5'd26;
      5'd6: return 5'd27;
      5'd7: return 5'd29;
      5'd8: return 5'd30;
      5'd9: return 5'd31;
      5'd10: return 5'd1;
      5'd11: return 5'd2;
      5'd12: return 5'd3;
      5'd13: return 5'd5;
      5'd14: return 5'd6;
      5'd15: return 5'd7;
      5'd16: return 5'd8;
      5'd17: return 5'd9;
      5'd18: return 5'd10;
      5'd19: return 5'd12;
      default: return 5'd0;
    endcase
  endfunction

  // Job queue, one entry per job from acceptance to its last exponent beat
  blx_fft_job_t job_q[JOB_DEPTH];
  logic [JOB_PTR_W-1:0] job_wr_ptr;
  logic [JOB_PTR_W-1:0] job_rd_ptr;
  logic job_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_ptr <= '0;
      job_rd_ptr <= '0;
    end else begin
      if (job_valid) begin
        job_wr_ptr <= job_wr_ptr + JOB_PTR_W'(1);
      end
      if (job_pop) begin
        job_rd_ptr <= job_rd_ptr + JOB_PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      job_q[job_wr_ptr] <= job;
    end
  end

  // Loss of each job, in job order
  // The feed settles a job's loss with its last CP read, which comes well before the job's final
  // exponent beat, so only that beat carries it. An earlier antenna's beat shows lost clear.
  logic [JOB_DEPTH-1:0] lost_q;
  logic [JOB_PTR_W-1:0] lost_wr_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_wr_ptr <= '0;
    end else if (lost_valid) begin
      lost_wr_ptr <= lost_wr_ptr + JOB_PTR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (lost_valid) begin
      lost_q[lost_wr_ptr] <= lost;
    end
  end

  // Bin classification
  logic [BIN_IDX_W-1:0] bin_index;
  logic bin_estimate;
  logic bin_data;
  logic bin_used;
  logic pass_end;

  always_comb begin
    for (int b = 0; b < BIN_IDX_W; b++) begin
      bin_index[b] = core_index[BIN_IDX_W-1-b];
    end
  end

  assign bin_estimate = NULL_MASK[bin_index] || PILOT_MASK[bin_index];
  assign bin_data = !bin_estimate;
  assign bin_used = USED_MASK[bin_index];
  assign pass_end = core_valid && (core_index == 5'(FFT_LEN - 1));
  assign job_pop = pass_end && (NUM_ANTENNAS == 1 || core_antenna);

  // Estimation beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_est_valid <= 1'b0;
    end else begin
      fft_est_valid <= core_valid && bin_estimate;
    end
  end

  always_ff @(posedge clk) begin
    if (core_valid && bin_estimate) begin
      fft_est_antenna <= core_antenna;
      fft_est_bin.bin <= bin_index;
      fft_est_bin.re  <= core_re;
      fft_est_bin.im  <= core_im;
    end
  end

  // Block exponent
  // A component's one's complement magnitude has bit 15 or 16 set exactly when it needs 17 or
  // 18 bits, so an OR over the pass stands in for the maximum.
  logic [1:0] magnitude_bits;
  logic [1:0] magnitude_acc;
  logic [1:0] magnitude_all;
  logic [EXP_W-1:0] pass_exp;
  logic [1:0] re_magnitude;
  logic [1:0] im_magnitude;

  assign re_magnitude = core_re[BIN_W:BIN_W-1] ^ {2{core_re[RAW_BIN_W-1]}};
  assign im_magnitude = core_im[BIN_W:BIN_W-1] ^ {2{core_im[RAW_BIN_W-1]}};
  assign magnitude_bits = (core_valid && bin_used) ? (re_magnitude | im_magnitude) : 2'b00;
  assign magnitude_all = magnitude_acc | magnitude_bits;
  assign pass_exp = magnitude_all[1] ? EXP_W'(2) : magnitude_all[0] ? EXP_W'(1) : EXP_W'(0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_acc <= '0;
    end else if (pass_end) begin
      magnitude_acc <= '0;
    end else if (core_valid) begin
      magnitude_acc <= magnitude_all;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_exp_valid <= 1'b0;
    end else begin
      fft_exp_valid <= pass_end;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_end) begin
      fft_exp <= pass_exp;
      fft_exp_antenna <= core_antenna;
      fft_exp_job <= job_q[job_rd_ptr];
      fft_exp_job.lost <= job_pop && lost_q[job_rd_ptr];
    end
  end

  // Bin buffer
  logic write_half;
  logic buffer_wr_en;
  logic [BUFFER_ADDR_W-1:0] buffer_wr_addr;
  logic [2*RAW_BIN_W-1:0] buffer_wr_data;
  logic buffer_rd_en;
  logic [BUFFER_ADDR_W-1:0] buffer_rd_addr;
  logic [2*RAW_BIN_W-1:0] buffer_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_half <= 1'b0;
    end else if (pass_end) begin
      write_half <= !write_half;
    end
  end

  assign buffer_wr_en   = core_valid && bin_data;
  assign buffer_wr_addr = {write_half, bin_index};
  assign buffer_wr_data = {core_im, core_re};

  blx_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(2 * RAW_BIN_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buffer_wr_en),
      .wr_addr(buffer_wr_addr),
      .wr_data(buffer_wr_data),
      .rd_en  (buffer_rd_en),
      .rd_addr(buffer_rd_addr),
      .rd_data(buffer_rd_data)
  );

  // Data bin readout
  logic read_active;
  logic [DATA_INDEX_W-1:0] read_index;
  logic read_half;
  logic read_antenna;
  logic [EXP_W-1:0] read_exp;
  logic read_end;

  assign read_end = read_active && (read_index == DATA_INDEX_W'(NUM_DATA_BINS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_index  <= '0;
    end else if (pass_end) begin
      read_active <= 1'b1;
      read_index  <= '0;
    end else if (read_active) begin
      read_index <= read_index + DATA_INDEX_W'(1);
      if (read_end) begin
        read_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_end) begin
      read_half <= write_half;
      read_antenna <= core_antenna;
      read_exp <= pass_exp;
    end
  end

  assign buffer_rd_en   = read_active;
  assign buffer_rd_addr = {read_half, data_bin_index(read_index)};

  // Mantissa rounding and saturation
  logic scale_valid;
  logic [BIN_IDX_W-1:0] scale_bin;
  logic scale_antenna;
  logic [EXP_W-1:0] scale_exp;
  logic signed [RAW_BIN_W-1:0] scale_re;
  logic signed [RAW_BIN_W-1:0] scale_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= read_active;
    end
  end

  always_ff @(posedge clk) begin
    if (read_active) begin
      scale_bin <= data_bin_index(read_index);
      scale_antenna <= read_antenna;
      scale_exp <= read_exp;
    end
  end

  assign scale_re = buffer_rd_data[RAW_BIN_W-1:0];
  assign scale_im = buffer_rd_data[2*RAW_BIN_W-1:RAW_BIN_W];

  function automatic logic signed [BIN_W-1:0] mantissa(input logic signed [RAW_BIN_W-1:0] value,
                                                       input logic [EXP_W-1:0] exponent);
    logic signed [RAW_BIN_W:0] rounded;
    rounded = ((RAW_BIN_W + 1)'(value) + (RAW_BIN_W + 1)'((1 << exponent) >> 1)) >>> exponent;
    if (rounded > (RAW_BIN_W + 1)'((1 << (BIN_W - 1)) - 1)) begin
      return {1'b0, {(BIN_W - 1) {1'b1}}};
    end else if (rounded < -(RAW_BIN_W + 1)'(1 << (BIN_W - 1))) begin
      return {1'b1, {(BIN_W - 1) {1'b0}}};
    end
    return rounded[BIN_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_data_valid <= 1'b0;
    end else begin
      fft_data_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      fft_data_antenna <= scale_antenna;
      fft_data_bin.bin <= scale_bin;
      fft_data_bin.re  <= mantissa(scale_re, scale_exp);
      fft_data_bin.im  <= mantissa(scale_im, scale_exp);
    end
  end

endmodule
