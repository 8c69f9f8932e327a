// Rotating-priority arbiter with a one-hot grant
module blx_rr_arbiter #(
    parameter int N = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [                        N-1:0] req,
    input  logic                                 grant_accept,
    output logic [                        N-1:0] grant,
    output logic                                 grant_valid,
    output logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  // Requesters at or above the pointer come first
  logic [N-1:0] priority_mask;
  logic [N-1:0] req_high;
  logic [INDEX_W-1:0] pointer;
  logic [INDEX_W-1:0] first_high;
  logic [INDEX_W-1:0] first_any;
  logic any_high;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      priority_mask[i] = INDEX_W'(i) >= pointer;
    end
  end

  assign req_high = req & priority_mask;

  always_comb begin
    any_high   = 1'b0;
    first_high = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_high[i]) begin
        any_high   = 1'b1;
        first_high = INDEX_W'(i);
      end
    end
  end

  always_comb begin
    first_any = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) begin
        first_any = INDEX_W'(i);
      end
    end
  end

  assign grant_valid = |req;
  assign grant_index = any_high ? first_high : first_any;
  assign grant = grant_valid ? (N'(1) << grant_index) : '0;

  // Priority moves past the winner once the grant is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (grant_valid && grant_accept) begin
      pointer <= (grant_index == INDEX_W'(N - 1)) ? '0 : grant_index + 1'b1;
    end
  end

endmodule
