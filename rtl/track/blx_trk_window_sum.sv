// One window sum of the CP correlator, accumulated in two halves.
// The low half's carry is registered and enters the high half one cycle later, so no carry runs
// across the whole word in one cycle. The sum reads as the high half plus the waiting carry,
// above the low half, which is exact in every cycle. A clear starts the sum at the term.
module blx_trk_window_sum #(
    parameter int WIDTH = 29,
    parameter int LOW_W = WIDTH / 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic [WIDTH-1:0] term,
    output logic [WIDTH-1:0] total
);

  localparam int HIGH_W = WIDTH - LOW_W;

  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic              carry_q;
  logic [   LOW_W:0] low_sum;

  assign low_sum = clear ? {1'b0, term[LOW_W-1:0]} : {1'b0, low_q} + {1'b0, term[LOW_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      low_q   <= low_sum[LOW_W-1:0];
      carry_q <= low_sum[LOW_W];
      high_q  <= clear ? term[WIDTH-1:LOW_W] : high_q + term[WIDTH-1:LOW_W] + HIGH_W'(carry_q);
    end
  end

  assign total = {high_q + HIGH_W'(carry_q), low_q};

endmodule
