// Newton-Raphson reciprocal of a positive integer, as a Q1.15 mantissa and the input's leading-one position.
// The input is normalized by its leading one, a 128-entry seed table gives the first guess and one
// iteration y0 (2 - x y0) refines it, so 1/in_value is about out_recip * 2^-(15 + out_lead).
// Each multiply is formed as eight small products in one stage and joined in the next, so no stage
// holds more than a short carry chain.
module blx_nr_recip
  import blx_eq_pkg::*;
  import blx_eq_tables_pkg::*;
#(
    parameter int IN_W = 39
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic [       IN_W-1:0] in_value,
    input  logic [EQ_LENGTH_W-1:0] in_zeros,
    output logic                   out_valid,
    output logic [ EQ_RECIP_W-1:0] out_recip,
    output logic [  EQ_LEAD_W-1:0] out_lead
);

  localparam int LATENCY = EQ_RECIP_LATENCY;
  localparam int MANT_W = 16;
  localparam int PRODUCT_W = 2 * MANT_W;
  localparam int ERROR_KEEP = 17;
  localparam int HALF_W = MANT_W / 2;
  localparam int HALVES = 2;
  localparam int SLICE_W = 4;
  localparam int SLICES = 4;

  if (IN_W < MANT_W) begin : g_width_check
    $error("blx_nr_recip needs IN_W >= 16");
  end

  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  // Normalization to Q1.15 and the seed
  // The caller gives the leading zeros of in_value as a 64-bit word, which lets it count them a stage
  // ahead. Bits below the mantissa are dropped here and after each multiply. A zero input gives lead
  // 63 and a zero mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          63:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    MANT_W-1:0] mant_s1;
  logic [EQ_RECIP_W-1:0] seed_s1;
  logic [ EQ_LEAD_W-1:0] lead_s1;

  assign normalized = 64'(in_value) << in_zeros;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_s1 <= normalized[63-:MANT_W];
      seed_s1 <= EQ_RECIP_SEED[normalized[62-:EQ_SEED_INDEX_W]];
      lead_s1 <= ~in_zeros[EQ_LEAD_W-1:0];
    end
  end

  // x * y0, as each seed slice times each mantissa half
  localparam int CHECK_PART_W = HALF_W + SLICE_W;

  logic [SLICES-1:0][HALVES-1:0][CHECK_PART_W-1:0] check_s2;
  logic [EQ_RECIP_W-1:0] seed_s2;
  logic [EQ_LEAD_W-1:0] lead_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int half = 0; half < HALVES; half++) begin
          check_s2[slice][half] <= mant_s1[half*HALF_W+:HALF_W] * seed_s1[slice*SLICE_W+:SLICE_W];
        end
      end
      seed_s2 <= seed_s1;
      lead_s2 <= lead_s1;
    end
  end

  // Bits 30 to 14 of x * y0, the only ones the error term takes
  logic [ PRODUCT_W-2:0] check_sum;
  logic [ERROR_KEEP-1:0] check_s3;
  logic [EQ_RECIP_W-1:0] seed_s3;
  logic [ EQ_LEAD_W-1:0] lead_s3;

  always_comb begin
    check_sum = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int half = 0; half < HALVES; half++) begin
        check_sum += (PRODUCT_W - 1)'(check_s2[slice][half]) << (slice * SLICE_W + half * HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      check_s3 <= check_sum[PRODUCT_W-2-:ERROR_KEEP];
      seed_s3  <= seed_s2;
      lead_s3  <= lead_s2;
    end
  end

  // y0 * (2 - x y0), as each seed half times each slice of the error term, the top slice a bit
  // wider. The one's complement of the low 31 bits of x y0 is 2 - x y0 less one LSB, which saves
  // the adder.
  localparam int TOP_SLICE_W = ERROR_KEEP - (SLICES - 1) * SLICE_W;
  localparam int REFINE_PART_W = HALF_W + TOP_SLICE_W;

  logic [ERROR_KEEP-1:0] error_kept;
  logic [SLICES-1:0][HALVES-1:0][REFINE_PART_W-1:0] refined_s4;
  logic [EQ_LEAD_W-1:0] lead_s4;

  assign error_kept = ~check_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int half = 0; half < HALVES; half++) begin
        for (int slice = 0; slice < SLICES - 1; slice++) begin
          refined_s4[slice][half] <= seed_s3[half*HALF_W+:HALF_W] *
              error_kept[slice*SLICE_W+:SLICE_W];
        end
        refined_s4[SLICES-1][half] <= seed_s3[half*HALF_W+:HALF_W] *
            error_kept[ERROR_KEEP-1-:TOP_SLICE_W];
      end
      lead_s4 <= lead_s3;
    end
  end

  // Join the parts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    refined = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int half = 0; half < HALVES; half++) begin
        refined += PRODUCT_W'(refined_s4[slice][half]) << (slice * SLICE_W + half * HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      out_recip <= refined[PRODUCT_W-1-:EQ_RECIP_W];
      out_lead  <= lead_s4;
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];

endmodule
