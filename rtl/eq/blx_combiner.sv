// Maximal-ratio combining for the diversity build.
// Antenna A's 20 bin terms are held until antenna B's arrive. Each pair is brought to the larger of its
// two scale-downs and added, so csi and signal are the sums over both antennas. The job is a burst
// when either antenna's symbol is, and its bins are tested only when both streams allow it.
module blx_combiner
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          est_comb_valid,
    input logic          est_comb_first,
    input logic          est_comb_last,
    input logic          est_comb_antenna,
    input blx_sym_hdr_t  est_comb_hdr,
    input blx_eq_erase_t est_comb_erase,
    input blx_eq_term_t  est_comb_term,

    output logic          comb_mmse_valid,
    output logic          comb_mmse_first,
    output logic          comb_mmse_last,
    output blx_sym_hdr_t  comb_mmse_hdr,
    output blx_eq_erase_t comb_mmse_erase,
    output blx_eq_comb_t  comb_mmse_term
);

  localparam int INDEX_W = $clog2(NUM_DATA_BINS);

  // Antenna A terms
  blx_eq_term_t               held_term   [NUM_DATA_BINS];
  logic         [INDEX_W-1:0] write_index;
  logic         [INDEX_W-1:0] read_index;
  logic                       term_a;
  logic                       term_b;

  assign term_a = est_comb_valid && !est_comb_antenna;
  assign term_b = est_comb_valid && est_comb_antenna;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
    end else begin
      if (term_a) write_index <= est_comb_last ? '0 : write_index + 1'b1;
      if (term_b) read_index <= est_comb_last ? '0 : read_index + 1'b1;
    end
  end

  // Antenna A's erasure controls, the same for all its bins
  blx_eq_erase_t held_erase;

  always_ff @(posedge clk) begin
    if (term_a) begin
      held_term[write_index] <= est_comb_term;
      held_erase <= est_comb_erase;
    end
  end

  function automatic blx_eq_erase_t joined_erase(input blx_eq_erase_t a, input blx_eq_erase_t b);
    blx_eq_erase_t result;
    result             = b;
    result.test.enable = a.test.enable && b.test.enable;
    result.burst       = a.burst || b.burst;
    return result;
  endfunction

  // The index never passes 19. The guard only bounds the read for synthesis.
  function automatic logic [INDEX_W-1:0] in_table(input logic [INDEX_W-1:0] value);
    return (value < INDEX_W'(NUM_DATA_BINS)) ? value : '0;
  endfunction

  // Pair read
  logic          valid_k0;
  logic          first_k0;
  logic          last_k0;
  blx_sym_hdr_t  hdr_k0;
  blx_eq_erase_t erase_k0;
  blx_eq_term_t  term_a_k0;
  blx_eq_term_t  term_b_k0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_k0 <= 1'b0;
    else valid_k0 <= term_b;
  end

  always_ff @(posedge clk) begin
    if (term_b) begin
      first_k0  <= est_comb_first;
      last_k0   <= est_comb_last;
      hdr_k0    <= est_comb_hdr;
      erase_k0  <= joined_erase(held_erase, est_comb_erase);
      term_a_k0 <= held_term[in_table(read_index)];
      term_b_k0 <= est_comb_term;
    end
  end

  // Align to the larger scale-down, truncating
  logic                            valid_k1;
  logic                            first_k1;
  logic                            last_k1;
  blx_sym_hdr_t                    hdr_k1;
  blx_eq_erase_t                   erase_k1;
  logic          [EQ_TERM_C_W-1:0] csi_a_k1;
  logic          [EQ_TERM_C_W-1:0] csi_b_k1;
  logic signed   [EQ_TERM_U_W-1:0] re_a_k1;
  logic signed   [EQ_TERM_U_W-1:0] re_b_k1;
  logic signed   [EQ_TERM_U_W-1:0] im_a_k1;
  logic signed   [EQ_TERM_U_W-1:0] im_b_k1;
  logic          [ EQ_SCALE_W-1:0] drop_a;
  logic          [ EQ_SCALE_W-1:0] drop_b;

  assign drop_a = (term_b_k0.scale > term_a_k0.scale) ? term_b_k0.scale - term_a_k0.scale : '0;
  assign drop_b = (term_a_k0.scale > term_b_k0.scale) ? term_a_k0.scale - term_b_k0.scale : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_k1 <= 1'b0;
    else valid_k1 <= valid_k0;
  end

  always_ff @(posedge clk) begin
    if (valid_k0) begin
      first_k1 <= first_k0;
      last_k1  <= last_k0;
      hdr_k1   <= hdr_k0;
      erase_k1 <= erase_k0;
      csi_a_k1 <= term_a_k0.csi >> drop_a;
      csi_b_k1 <= term_b_k0.csi >> drop_b;
      re_a_k1  <= term_a_k0.re >>> drop_a;
      re_b_k1  <= term_b_k0.re >>> drop_b;
      im_a_k1  <= term_a_k0.im >>> drop_a;
      im_b_k1  <= term_b_k0.im >>> drop_b;
    end
  end

  // Sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) comb_mmse_valid <= 1'b0;
    else comb_mmse_valid <= valid_k1;
  end

  always_ff @(posedge clk) begin
    if (valid_k1) begin
      comb_mmse_first    <= first_k1;
      comb_mmse_last     <= last_k1;
      comb_mmse_hdr      <= hdr_k1;
      comb_mmse_erase    <= erase_k1;
      comb_mmse_term.csi <= EQ_COMB_C_W'(csi_a_k1) + EQ_COMB_C_W'(csi_b_k1);
      comb_mmse_term.re  <= EQ_COMB_U_W'(re_a_k1) + EQ_COMB_U_W'(re_b_k1);
      comb_mmse_term.im  <= EQ_COMB_U_W'(im_a_k1) + EQ_COMB_U_W'(im_b_k1);
    end
  end

endmodule
