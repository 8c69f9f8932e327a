// Link CFG writes at the register file's ports, against that link's apply strobe
module blx_regfile_probe
  import blx_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [  MAX_LINKS-1:0] hop_regs_apply
);
  localparam int LINK_PAGE = 'h100;
  localparam int LINK_STRIDE = 'h40;
  localparam int NO_APPLY = 99;

  longint cycle = 0;

  // Address and data held until the later handshake
  logic aw_taken = 1'b0;
  logic w_taken = 1'b0;
  logic [AXIL_ADDR_W-1:0] address;
  logic [AXIL_DATA_W-1:0] data;

  // A write is committed in the cycle of its later handshake
  logic aw_now;
  logic w_now;
  logic commit;
  logic [AXIL_ADDR_W-1:0] commit_address;
  int commit_link;

  assign aw_now = s_axil_awvalid && s_axil_awready;
  assign w_now = s_axil_wvalid && s_axil_wready;
  assign commit = (aw_now || aw_taken) && (w_now || w_taken) && (aw_now || w_now);
  assign commit_address = aw_now ? s_axil_awaddr : address;

  always_comb begin
    int offset;
    offset = int'(commit_address & ~AXIL_ADDR_W'(3)) - LINK_PAGE;
    commit_link = -1;
    if (offset >= 0 && offset % LINK_STRIDE == 0 && offset / LINK_STRIDE < MAX_LINKS)
      commit_link = offset / LINK_STRIDE;
  end

  // A CFG write waiting one cycle for the apply strobe after it
  bit pending = 0;
  blx_probe_pkg::blx_probe_write_t waiting;

  initial blx_probe_pkg::regfile_probes++;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      aw_taken = 1'b0;
      w_taken = 1'b0;
      pending = 0;
    end else begin
      if (pending) begin
        if (hop_regs_apply[waiting.link]) begin
          waiting.apply_offset = -1;
          blx_probe_pkg::writes_before_apply++;
        end
        blx_probe_pkg::cfg_writes.push_back(waiting);
        pending = 0;
      end
      if (commit && commit_link >= 0) begin
        waiting.cycle = cycle;
        waiting.link = commit_link;
        waiting.data = w_now ? s_axil_wdata : data;
        waiting.apply_offset = NO_APPLY;
        if (hop_regs_apply[commit_link]) begin
          waiting.apply_offset = 0;
          blx_probe_pkg::writes_on_apply++;
        end
        pending = 1;
      end
      if (aw_now) address = s_axil_awaddr;
      if (w_now) data = s_axil_wdata;
      aw_taken = (aw_taken || aw_now) && !commit;
      w_taken  = (w_taken || w_now) && !commit;
    end
  end

  cover_cfg_write_on_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit && commit_link >= 0 && hop_regs_apply[commit_link]);
endmodule
