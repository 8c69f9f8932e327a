-f dv/gate/netlist_single.f
dv/gate/tb_gate_xstart.sv
