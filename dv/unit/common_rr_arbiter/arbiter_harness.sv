// One blx_rr_arbiter against a rotating-priority model, with held and dropped requests
module arbiter_harness #(
    parameter int N = 4,
    parameter int CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic rst_n;
  logic [N-1:0] req;
  logic grant_accept;
  logic [N-1:0] grant;
  logic grant_valid;
  logic [INDEX_W-1:0] grant_index;

  int model_pointer;
  int waited[N];
  int max_waited;
  int accepted;

  blx_rr_arbiter #(
      .N(N)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .grant_accept(grant_accept),
      .grant       (grant),
      .grant_valid (grant_valid),
      .grant_index (grant_index)
  );

  function automatic int model_winner(input logic [N-1:0] requests, input int pointer);
    for (int offset = 0; offset < N; offset++) begin
      if (requests[(pointer+offset)%N]) begin
        return (pointer + offset) % N;
      end
    end
    return -1;
  endfunction

  // Requesters hold until served, except for a few that give up, and the consumer stalls at times.
  // At the highest density a served requester asks again at once, which reaches the wait bound.
  initial begin
    int density;
    done = 1'b0;
    rst_n = 1'b0;
    req = '0;
    grant_accept = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      density = (cycle / 500) % 4;
      for (int i = 0; i < N; i++) begin
        if (req[i] && grant[i] && grant_accept) begin
          req[i] = density == 3;
        end else if (req[i] && $urandom_range(0, 99) == 0) begin
          req[i] = 1'b0;
        end else if (!req[i]) begin
          req[i] = $urandom_range(0, 9) < 3 * density + 1;
        end
      end
      grant_accept = $urandom_range(0, 3) != 0;
      if (cycle == CYCLES / 2) begin
        #2 rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      @(negedge clk);
    end
    req = '0;
    @(negedge clk);
    if (N > 1 && max_waited < N - 1) begin
      $error("N %0d: the wait bound was never reached (longest %0d)", N, max_waited);
      errors++;
    end
    done = 1'b1;
  end

  initial begin
    int winner;
    errors = 0;
    checks = 0;
    accepted = 0;
    max_waited = 0;
    model_pointer = 0;
    for (int i = 0; i < N; i++) begin
      waited[i] = 0;
    end
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        model_pointer = 0;
        for (int i = 0; i < N; i++) begin
          waited[i] = 0;
        end
      end else begin
        winner = model_winner(req, model_pointer);
        checks++;
        if (grant_valid !== (winner >= 0) || (winner >= 0 && (grant !== N'(1) << winner ||
            grant_index !== INDEX_W'(winner))) || (winner < 0 && grant !== '0)) begin
          errors++;
          $error("N %0d: req %b pointer %0d, grant %b index %0d, expected winner %0d", N, req,
                 model_pointer, grant, grant_index, winner);
        end
        if (winner >= 0 && grant_accept) begin
          accepted++;
          for (int i = 0; i < N; i++) begin
            if (i == winner || !req[i]) begin
              waited[i] = 0;
            end else begin
              waited[i]++;
              if (waited[i] > max_waited) begin
                max_waited = waited[i];
              end
              if (waited[i] > N - 1) begin
                errors++;
                $error("N %0d: requester %0d passed over %0d times", N, i, waited[i]);
              end
            end
          end
          model_pointer = (winner + 1) % N;
        end else begin
          for (int i = 0; i < N; i++) begin
            if (!req[i]) begin
              waited[i] = 0;
            end
          end
        end
      end
    end
  end

endmodule
