// Age order over N requesters with a one-hot oldest-candidate output.
// Each pair of requesters keeps one bit that says which of the two entered first. A requester that
// enters is placed behind every requester already present. Requesters that enter in the same cycle
// are ordered by number, starting at a pointer that moves up by one after every such tie, and a
// request that is not yet a candidate keeps its age.
module blx_sched_age_matrix #(
    parameter int N = 32
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] insert,
    input  logic [N-1:0] candidate,
    output logic [N-1:0] oldest
);

  localparam int INDEX_W = (N > 1) ? $clog2(N) : 1;

  // Upper triangle only: first_older_q[i][j] for i < j says i entered before j
  logic [N-1:0][N-1:0] first_older_q;
  logic [N-1:0][N-1:0] older;
  logic [INDEX_W-1:0] tie_pointer_q;
  logic [N-1:0] tie_passed;
  logic tie;

  // Counted from the pointer, requester i comes before requester j > i unless the pointer lies in
  // (i, j]. So each pair needs only whether the pointer has passed each of the two.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      tie_passed[i] = tie_pointer_q > INDEX_W'(i);
    end
  end

  // Full relation from the triangle
  always_comb begin
    older = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i < j) begin
          older[i][j] = first_older_q[i][j];
        end else if (i > j) begin
          older[i][j] = !first_older_q[j][i];
        end
      end
    end
  end

  // Oldest candidate
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (j != i) begin
          beaten = beaten | (candidate[j] & older[j][i]);
        end
      end
      oldest[i] = candidate[i] & !beaten;
    end
  end

  // Order update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_older_q <= '0;
    end else if (|insert) begin
      for (int i = 0; i < N; i++) begin
        for (int j = i + 1; j < N; j++) begin
          if (insert[i] && insert[j]) begin
            first_older_q[i][j] <= !(tie_passed[i] && !tie_passed[j]);
          end else if (insert[i]) begin
            first_older_q[i][j] <= 1'b0;
          end else if (insert[j]) begin
            first_older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // Tie pointer
  always_comb begin
    int entering;
    entering = 0;
    for (int i = 0; i < N; i++) begin
      entering += int'(insert[i]);
    end
    tie = entering > 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tie_pointer_q <= '0;
    end else if (tie) begin
      tie_pointer_q <= (tie_pointer_q == INDEX_W'(N - 1)) ? '0 : tie_pointer_q + 1'b1;
    end
  end

endmodule
