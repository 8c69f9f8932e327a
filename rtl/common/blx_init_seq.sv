// Per-link context clear after reset
module blx_init_seq
  import blx_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    output logic              init_busy,
    output logic              init_clear_valid,
    output logic [LINK_W-1:0] init_clear_index
);

  // The clear starts on the first edge after release and covers every link index, in the
  // diversity build too, so units can size their contexts by MAX_LINKS.
  localparam logic [LINK_W-1:0] LAST_INDEX = LINK_W'(MAX_LINKS - 1);

  logic clear_start;
  logic clear_done;

  assign clear_start = init_busy && !init_clear_valid;
  assign clear_done  = init_clear_valid && (init_clear_index == LAST_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
    end else if (clear_done) begin
      init_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_clear_valid <= 1'b0;
    end else if (clear_start || clear_done) begin
      init_clear_valid <= clear_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_clear_index <= '0;
    end else if (init_clear_valid) begin
      init_clear_index <= init_clear_index + 1'b1;
    end
  end

endmodule
