// Age order over N requesters with a one-hot oldest-candidate output.
// Each pair of requesters keeps one bit that says which of the two entered first. A requester that
// enters is placed behind every requester already present; requesters that enter in the same cycle
// are ordered among themselves by link number, starting at a pointer that advances after every such
// tie. The order is kept while a requester waits, so a request that is not yet a candidate keeps
// its age.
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

  // Upper triangle only: first_older[i][j] for i < j says i entered before j
  logic [N-1:0][N-1:0] first_older;
  logic [N-1:0][N-1:0] older;
  logic [INDEX_W-1:0] tie_pointer;
  logic tie;

  function automatic logic [INDEX_W-1:0] rotated(input logic [INDEX_W-1:0] index,
                                                 input logic [INDEX_W-1:0] pointer);
    return index - pointer;
  endfunction

  // Full relation from the triangle
  always_comb begin
    older = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i < j) begin
          older[i][j] = first_older[i][j];
        end else if (i > j) begin
          older[i][j] = !first_older[j][i];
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
      first_older <= '0;
    end else if (|insert) begin
      for (int i = 0; i < N; i++) begin
        for (int j = i + 1; j < N; j++) begin
          if (insert[i] && insert[j]) begin
            first_older[i][j] <= rotated(INDEX_W'(i), tie_pointer) <
                rotated(INDEX_W'(j), tie_pointer);
          end else if (insert[i]) begin
            first_older[i][j] <= 1'b0;
          end else if (insert[j]) begin
            first_older[i][j] <= 1'b1;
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
      tie_pointer <= '0;
    end else if (tie) begin
      tie_pointer <= (tie_pointer == INDEX_W'(N - 1)) ? '0 : tie_pointer + 1'b1;
    end
  end

endmodule
