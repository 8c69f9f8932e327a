# Simulator commands. Arguments: file list, top module, seed, plusargs.
SIM_TOOLS := poppy
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) $(4)
sim_elab = poppy sim --lint-only -f $(1) --top $(2)
