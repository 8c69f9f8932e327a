// Assertions for blx_rr_arbiter
`ifndef SYNTHESIS
module blx_rr_arbiter_checker #(
    parameter int N = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                        N-1:0] req,
    input logic                                 grant_accept,
    input logic [                        N-1:0] grant,
    input logic                                 grant_valid,
    input logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_index
);

  localparam int WAIT_W = $clog2(N + 1) + 1;

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant not one-hot: %b", grant);

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant %b without request %b", grant, req);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|req) && grant_valid == (|grant))
  else $error("grant_valid disagrees with requests");

  a_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else $error("grant_index %0d disagrees with grant %b", grant_index, grant);

  // Grants taken by others while a requester waits
  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] others_served;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        others_served <= '0;
      end else if (!req[i] || (grant[i] && grant_accept)) begin
        others_served <= '0;
      end else if (grant_valid && grant_accept) begin
        others_served <= others_served + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) others_served <= WAIT_W'(N - 1))
    else $error("requester %0d passed over %0d times", i, others_served);
  end

endmodule
`endif
