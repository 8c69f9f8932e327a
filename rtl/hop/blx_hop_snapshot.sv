// Two-word proposal snapshot of the hop quality table. A read of the low word returns the live
// low word and captures the link's live high word in a small RAM, and the next read of the high
// word returns that capture and releases it. Without a capture the high word is the live one.
module blx_hop_snapshot
  import blx_pkg::*;
  import blx_hopset_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                            snap_read_valid,
    input  logic               [LINK_W-1:0] snap_read_link,
    input  logic                            snap_read_high,
    input  logic               [      31:0] live_low,
    input  blx_snapshot_high_t              live_high,
    output logic               [      31:0] snap_read_data
);

  logic               [MAX_LINKS-1:0] held_q;
  blx_snapshot_high_t                 capture_rd_data;
  logic                               read_d1;
  logic                               high_d1;
  logic                               held_d1;
  logic               [         31:0] live_d1;

  blx_ram_1r1w #(
      .DEPTH(MAX_LINKS),
      .WIDTH($bits(blx_snapshot_high_t))
  ) u_capture (
      .clk    (clk),
      .wr_en  (snap_read_valid && !snap_read_high),
      .wr_addr(snap_read_link),
      .wr_data(live_high),
      .rd_en  (snap_read_valid && snap_read_high),
      .rd_addr(snap_read_link),
      .rd_data(capture_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else if (snap_read_valid) held_q[snap_read_link] <= !snap_read_high;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_d1 <= 1'b0;
    else read_d1 <= snap_read_valid;
  end

  always_ff @(posedge clk) begin
    if (snap_read_valid) begin
      high_d1 <= snap_read_high;
      held_d1 <= held_q[snap_read_link];
      live_d1 <= snap_read_high ? live_high : live_low;
    end
  end

  always_ff @(posedge clk) begin
    if (read_d1) snap_read_data <= (high_d1 && held_d1) ? capture_rd_data : live_d1;
  end

endmodule
