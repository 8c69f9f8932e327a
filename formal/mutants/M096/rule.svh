// Register map, Commands: a command write produces one regs_hop_cmd_valid pulse in the cycle
// after the write cycle, and the pulse carries the link, the command and the link's start
// arguments. regs_hop_cmd means nothing outside the pulse, so it is compared only with it.
import blx_pkg::*;

localparam int CMD_BITS = $bits(blx_cmd_t);

always_comb begin
  if (gold_o_regs_hop_cmd_valid) assert (gold_o_regs_hop_cmd == gate_o_regs_hop_cmd);
end

// From reset up to the first command pulse the two copies may hold different arguments. A
// command pulse loads both copies from the same write, and after it they stay equal.
logic cmd_loose;
logic cmd_loose_next;

always_comb begin
  cmd_loose_next = cmd_loose;
  if (gold_d_regs_hop_cmd_valid) cmd_loose_next = 1'b0;
  if (!rst_n) cmd_loose_next = 1'b1;
end

always_ff @(posedge clk) cmd_loose <= cmd_loose_next;

// The front end keeps one flop per field of the command
logic [CMD_BITS-1:0] gold_q_cmd;
logic [CMD_BITS-1:0] gate_q_cmd;
logic [CMD_BITS-1:0] gold_d_cmd;
logic [CMD_BITS-1:0] gate_d_cmd;

assign gold_q_cmd = {gold_q_regs_hop_cmd_link, gold_q_regs_hop_cmd_cmd, gold_q_regs_hop_cmd_boundary_a,
    gold_q_regs_hop_cmd_boundary_b, gold_q_regs_hop_cmd_hop, gold_q_regs_hop_cmd_seed};
assign gate_q_cmd = {gate_q_regs_hop_cmd_link, gate_q_regs_hop_cmd_cmd, gate_q_regs_hop_cmd_boundary_a,
    gate_q_regs_hop_cmd_boundary_b, gate_q_regs_hop_cmd_hop, gate_q_regs_hop_cmd_seed};
assign gold_d_cmd = {gold_d_regs_hop_cmd_link, gold_d_regs_hop_cmd_cmd, gold_d_regs_hop_cmd_boundary_a,
    gold_d_regs_hop_cmd_boundary_b, gold_d_regs_hop_cmd_hop, gold_d_regs_hop_cmd_seed};
assign gate_d_cmd = {gate_d_regs_hop_cmd_link, gate_d_regs_hop_cmd_cmd, gate_d_regs_hop_cmd_boundary_a,
    gate_d_regs_hop_cmd_boundary_b, gate_d_regs_hop_cmd_hop, gate_d_regs_hop_cmd_seed};

always_comb begin
  if (!cmd_loose) assume (gold_q_cmd == gate_q_cmd);
  if (q_regs_hop_cmd_valid) assume (!cmd_loose);
  if (!cmd_loose_next) assert (gold_d_cmd == gate_d_cmd);
  if (gold_d_regs_hop_cmd_valid) assert (!cmd_loose_next);
end
