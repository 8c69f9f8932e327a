// Proof harness of blx_sync_fifo with two tagged words
module blx_sync_fifo_formal #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             tag_push
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int LEVEL_W = COUNT_W + 1;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef enum logic [1:0] {
    TAG_IDLE,
    TAG_INSIDE,
    TAG_GONE
  } tag_state_e;

  typedef struct packed {
    tag_state_e         state;
    logic [LEVEL_W-1:0] ahead;
    logic [WIDTH-1:0]   data;
  } tag_t;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  blx_sync_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Words held, counted from the ports alone
  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] level;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Tagged words
  // The first tag goes to any push the solver picks, the second to any later push. Each tag
  // counts the words ahead of it, so it must reach the head exactly when they have all left.
  tag_t first_tag;
  tag_t second_tag;
  logic take_first;
  logic take_second;

  assign take_first = push && tag_push && (first_tag.state == TAG_IDLE);
  assign take_second = push && tag_push && (first_tag.state != TAG_IDLE) &&
      (second_tag.state == TAG_IDLE);

  function automatic tag_t tag_next(input tag_t tag, input logic take, input logic [WIDTH-1:0] data,
                                    input logic [LEVEL_W-1:0] level_now, input logic pop_now);
    tag_t next;
    next = tag;
    if (take) begin
      next.state = TAG_INSIDE;
      next.ahead = level_now - LEVEL_W'(pop_now);
      next.data  = data;
    end else if ((tag.state == TAG_INSIDE) && pop_now) begin
      if (tag.ahead == '0) begin
        next.state = TAG_GONE;
      end else begin
        next.ahead = tag.ahead - 1'b1;
      end
    end
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_tag  <= '0;
      second_tag <= '0;
    end else begin
      first_tag  <= tag_next(first_tag, take_first, in_data, level, pop);
      second_tag <= tag_next(second_tag, take_second, in_data, level, pop);
    end
  end

  // Head held while stalled
  logic             stalled_q;
  logic [WIDTH-1:0] stalled_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_data_q <= out_data;
  end

  // Properties
  always_comb begin
    if (started && rst_n) begin
      // Occupancy and flow control
      assert (level <= LEVEL_W'(DEPTH));
      assert (LEVEL_W'(count) == level);
      assert (in_ready == (level != LEVEL_W'(DEPTH)));
      assert (out_valid == (level != '0));

      // Each tagged word leaves once, in order, with its own data
      if (first_tag.state == TAG_INSIDE) begin
        assert (first_tag.ahead < level);
        if (pop && (first_tag.ahead == '0)) begin
          assert (out_data == first_tag.data);
        end
      end
      if (second_tag.state == TAG_INSIDE) begin
        assert (second_tag.ahead < level);
        if (pop && (second_tag.ahead == '0)) begin
          assert (out_data == second_tag.data);
        end
        if (first_tag.state == TAG_INSIDE) begin
          assert (first_tag.ahead < second_tag.ahead);
        end
      end
      if (second_tag.state == TAG_GONE) begin
        assert (first_tag.state == TAG_GONE);
      end

      // Stalled head stays put
      if (stalled_q) begin
        assert (out_valid);
        assert (out_data == stalled_data_q);
      end

      // Reachable corners
      cover (push && pop);
      cover ((level == LEVEL_W'(DEPTH)) && in_valid && pop);
      cover ((second_tag.state == TAG_GONE) && (second_tag.data != first_tag.data));
    end
  end

  // Internal invariants
  // k-induction needs these to close because a tagged word can sit in storage for any time. The
  // PDR task leaves them out and proves the port properties alone.
`ifdef BLX_FORMAL_INVARIANTS
  function automatic logic [PTR_W-1:0] slot(input logic [PTR_W-1:0] head,
                                            input logic [LEVEL_W-1:0] ahead);
    logic [LEVEL_W:0] position;
    position = (LEVEL_W + 1)'(head) + (LEVEL_W + 1)'(ahead);
    if (position >= (LEVEL_W + 1)'(DEPTH)) begin
      position = position - (LEVEL_W + 1)'(DEPTH);
    end
    return PTR_W'(position);
  endfunction

  always_comb begin
    if (started && rst_n) begin
      assert (first_tag.state != tag_state_e'(2'd3));
      assert (second_tag.state != tag_state_e'(2'd3));
      if (second_tag.state != TAG_IDLE) begin
        assert (first_tag.state != TAG_IDLE);
      end
      if (first_tag.state == TAG_INSIDE) begin
        assert (u_fifo.mem[slot(u_fifo.rd_ptr, first_tag.ahead)] == first_tag.data);
      end
      if (second_tag.state == TAG_INSIDE) begin
        assert (u_fifo.mem[slot(u_fifo.rd_ptr, second_tag.ahead)] == second_tag.data);
      end
      assert (int'(u_fifo.rd_ptr) < DEPTH);
      assert (int'(u_fifo.wr_ptr) < DEPTH);
      assert (slot(u_fifo.rd_ptr, level) == u_fifo.wr_ptr);
    end
  end
`endif

endmodule
